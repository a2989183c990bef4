#include "selftest.h"

namespace selftest {

using namespace fbd::enc;

namespace {

void expect_words(const char *name, const Bundle &got, uint32_t w3, uint32_t w2, uint32_t w1, uint32_t w0) {
  bool ok = got.word[3] == w3 && got.word[2] == w2 && got.word[1] == w1 && got.word[0] == w0;
  char text[160];
  std::snprintf(text, sizeof text, "got %08x_%08x_%08x_%08x want %08x_%08x_%08x_%08x", got.word[3], got.word[2],
                got.word[1], got.word[0], w3, w2, w1, w0);
  check(ok, std::string("encode ") + name, text);
}

}  // namespace

// words worked out by hand from the slot field tables
void test_encode() {
  expect_words("add r3 r1 r2", bundle(s_add(3, 1, 2)), 0x04624000, 0x00000000, 0, 0);
  expect_words("loop 5 end 0x10", bundle(s_loop(5, 0x10)), 0xa0000010, 0x00050000, 0, 0);
  expect_words("csrw coef 1 word 1, r5", bundle(s_csrw(coef_offset(1, 1), 5)), 0x740a0000, 0x01090000, 0, 0);
  expect_words("addi r15 r0 -1", bundle(s_addi(15, 0, -1)), 0x41e00000, 0xffff0000, 0, 0);
  expect_words("vld v31 r2 +64 postinc", bundle(s_vld(31, 2, 64, AMODE_POSTINC)), 0xcbe40800, 0x00400000, 0, 0);
  expect_words("doth v7", bundle(0, v_doth(7, 2, true, DOT_BASE_BIAS, 3, true, true, 4, -1)), 0, 0x000009c0,
               0x0015f4f0, 0);
  expect_words("vslide v1 v2 v3 k5", bundle(0, v_slide(1, 2, 3, 5)), 0, 0x00009044, 0x30000005, 0);
  expect_words("gamma raw", bundle(0, 0, p_raw(POP_GAMMA, 2, 3, 4, 1, true, 1)), 0, 0, 0, 0x08864700);
  expect_words("push v9 eol sof", bundle(s_push(9, true, true)), 0xb9200000, 0x00030000, 0, 0);

  Bundle mixed = bundle(s_j(0x7ff), v_add(1, 2, 3), 0);
  check(scalar_slot(mixed) == s_j(0x7ff) && vector_slot(mixed) == v_add(1, 2, 3) && pixel_slot(mixed) == 0,
        "encode slot extraction");
}

}  // namespace selftest
