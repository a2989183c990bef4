#include "selftest.h"

namespace selftest {

using namespace fbd::enc;

namespace {

void simple_loops() {
  {
    Bench b;
    b.put(0, s_li(1, 0));
    b.put(1, s_loop(4, 5));
    b.put(4, s_addi(1, 1, 1));
    b.put(5, s_addi(1, 1, 10));
    b.put(6, s_halt());
    b.go();
    expect_pcs(b.model, {0, 1, 2, 3, 4, 5, 4, 5, 4, 5, 4, 5, 6}, "loop count 4");
    expect_eq(b.model.sreg(1), 44u, "loop count 4 result");
    expect_eq(b.model.loop_depth(), 0, "loop popped at exit");
    expect_eq(b.model.cycle(), 13u, "loop costs no cycle");
  }
  {
    Bench b;
    b.put(0, s_li(1, 0));
    b.put(1, s_loop(0, 5));
    b.put(4, s_addi(1, 1, 1));
    b.put(5, s_addi(1, 1, 10));
    b.put(6, s_halt());
    b.go();
    expect_pcs(b.model, {0, 1, 2, 3, 6}, "loop count 0 skips the body");
    expect_eq(b.model.sreg(1), 0u, "loop count 0 result");
  }
  {
    Bench b;
    b.put(0, s_li(1, 0));
    b.put(1, s_loop(1, 5));
    b.put(4, s_addi(1, 1, 1));
    b.put(5, s_addi(1, 1, 10));
    b.put(6, s_halt());
    b.go();
    expect_pcs(b.model, {0, 1, 2, 3, 4, 5, 6}, "loop count 1");
  }
  {
    Bench b;
    b.put(0, s_li(1, 0));
    b.put(1, s_loop(3, 4));
    b.put(4, s_addi(1, 1, 1));
    b.put(5, s_halt());
    b.go();
    expect_pcs(b.model, {0, 1, 2, 3, 4, 4, 4, 5}, "one-bundle body");
    expect_eq(b.model.sreg(1), 3u, "one-bundle body result");
  }
  for (uint32_t high : {1u, 0u}) {
    Bench b;
    b.put(0, s_lui(5, 1));
    b.put(1, s_ori(5, 5, high ? 2 : 0));
    b.put(2, s_li(1, 0));
    b.put(3, s_loopr(5, 7));
    b.put(6, s_addi(1, 1, 1));
    b.put(8, s_halt());
    b.go();
    if (high) {
      expect_pcs(b.model, {0, 1, 2, 3, 4, 5, 6, 7, 6, 7, 8}, "loopr counts ra[15:0]");
    } else {
      expect_pcs(b.model, {0, 1, 2, 3, 4, 5, 8}, "loopr zero count");
    }
  }
}

void nested_loops() {
  Bench b;
  b.put(0, s_li(1, 0));
  b.put(1, s_loop(2, 9));
  b.put(4, s_loop(3, 7));
  b.put(7, s_addi(1, 1, 1));
  b.put(9, s_addi(1, 1, 100));
  b.put(10, s_halt());
  b.go();
  expect_pcs(b.model, {0, 1, 2, 3, 4, 5, 6, 7, 7, 7, 8, 9, 4, 5, 6, 7, 7, 7, 8, 9, 10}, "nested loops");
  expect_eq(b.model.sreg(1), 206u, "nested loops result");
  expect_eq(b.model.cause(), CAUSE_NONE, "nested loops no error");
}

void branch_in_last_bundle() {
  // the delay slots of the exit branch are a loop-back, and their count changes stay
  {
    Bench b;
    b.put(0, s_li(1, 0));
    b.put(1, s_loop(3, 5));
    b.put(2, s_li(9, 1));
    b.put(4, s_addi(1, 1, 1));
    b.put(5, s_beq(1, 9, 20));
    b.put(20, s_halt());
    b.go();
    expect_pcs(b.model, {0, 1, 2, 3, 4, 5, 4, 5, 20}, "exit branch in the last bundle");
    expect_eq(b.model.sreg(1), 2u, "exit branch delay slots execute");
    expect_eq(b.model.loop_depth(), 0, "exit branch pops the loop");
  }
  {
    Bench b;
    b.put(0, s_li(1, 0));
    b.put(1, s_loop(2, 5));
    b.put(2, s_li(9, 1));
    b.put(4, s_addi(1, 1, 1));
    b.put(5, s_beq(1, 9, 4));
    b.put(6, s_halt());
    b.go();
    expect_pcs(b.model, {0, 1, 2, 3, 4, 5, 4, 5, 4, 5, 6}, "branch back into the body from its last bundle");
    expect_eq(b.model.sreg(1), 3u, "branch back result");
  }
}

// a branch taken only in the first iteration skips bundles of the body
void first_iteration_skip() {
  Bench b;
  b.put(0, s_li(3, 0));
  b.put(1, s_loop(3, 9));
  b.put(2, s_li(1, 0));
  b.put(3, s_li(2, 0));
  b.put(4, s_beq(2, 3, 8));
  b.put(5, s_li(2, 1));
  b.put(7, s_addi(1, 1, 100));
  b.put(8, s_addi(1, 1, 1));
  b.put(10, s_halt());
  b.go();
  expect_pcs(b.model, {0, 1, 2, 3, 4, 5, 6, 8, 9, 4, 5, 6, 7, 8, 9, 4, 5, 6, 7, 8, 9, 10},
             "branch skips bundles in the first iteration");
  expect_eq(b.model.sreg(1), 203u, "first-iteration skip result");
}

void branch_out_of_inner_loop() {
  Bench b;
  b.put(0, s_li(1, 0));
  b.put(1, s_loop(2, 12));
  b.put(4, s_loop(5, 9));
  b.put(7, s_j(11));
  b.put(8, s_addi(1, 1, 1));
  b.put(9, s_addi(1, 1, 2));
  b.put(10, s_addi(1, 1, 1000));
  b.put(11, s_addi(1, 1, 100));
  b.put(13, s_halt());
  b.go();
  expect_pcs(b.model, {0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 11, 12, 4, 5, 6, 7, 8, 9, 11, 12, 13},
             "branch leaves the inner loop only");
  expect_eq(b.model.sreg(1), 206u, "branch out of inner loop result");
  expect_eq(b.model.cause(), CAUSE_NONE, "branch out of inner loop no error");
}

// a target before the start of the body also leaves the loop
void branch_before_body() {
  Bench b;
  b.put(0, s_li(1, 0));
  b.put(1, s_li(2, 1));
  b.put(2, s_j(10));
  b.put(5, s_addi(1, 1, 1000));
  b.put(6, s_halt());
  b.put(10, s_loop(3, 14));
  b.put(13, s_addi(1, 1, 1));
  b.put(14, s_beq(1, 2, 5));
  b.go();
  expect_pcs(b.model, {0, 1, 2, 3, 4, 10, 11, 12, 13, 14, 13, 14, 5, 6}, "branch back before the body");
  expect_eq(b.model.sreg(1), 1002u, "branch back before the body result");
  expect_eq(b.model.loop_depth(), 0, "branch before the body pops the loop");
}

void loop_errors() {
  {
    Bench b;
    b.put(0, s_loop(1, 20));
    b.put(3, s_loop(1, 19));
    b.put(6, s_loop(1, 18));
    b.put(9, s_loop(0, 12));
    b.put(13, s_halt());
    b.go();
    expect_pcs(b.model, {0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 13}, "fourth loop with zero count");
    expect_eq(b.model.cause(), CAUSE_NONE, "zero count is no overflow");
  }
  {
    Bench b;
    b.put(0, s_loop(1, 20));
    b.put(3, s_loop(1, 19));
    b.put(6, s_loop(1, 18));
    b.put(9, s_loop(1, 12));
    b.go();
    expect_eq(b.model.cause(), CAUSE_LOOP_OVERFLOW, "fourth loop overflows");
    expect_eq(b.model.error_pc(), 9u, "overflow pc");
    expect_pcs(b.model, {0, 1, 2, 3, 4, 5, 6, 7, 8, 9}, "nothing issues after overflow");
  }
  {
    Bench b;
    b.put(0, s_loop(1, 20));
    b.put(3, s_loop(1, 19));
    b.put(6, s_loop(1, 18));
    b.put(9, s_loop(1, 30));
    b.go();
    expect_eq(b.model.cause(), CAUSE_LOOP_OVERFLOW, "overflow ahead of nest");
  }
  {
    Bench b;
    b.put(0, s_loop(2, 2));
    b.go();
    expect_eq(b.model.cause(), CAUSE_LOOP_NEST, "empty body");
    expect_eq(b.model.error_pc(), 0u, "empty body pc");
  }
  {
    Bench b;
    b.put(0, s_loop(2, 10));
    b.put(3, s_loop(2, 10));
    b.go();
    expect_eq(b.model.cause(), CAUSE_LOOP_NEST, "inner ends with the outer");
    expect_eq(b.model.error_pc(), 3u, "inner nest pc");
  }
  {
    Bench b;
    b.put(0, s_loop(0, 1));
    b.go();
    expect_eq(b.model.cause(), CAUSE_FETCH_RANGE, "zero count raises no loop error and runs on");
  }
}

}  // namespace

void test_loops() {
  simple_loops();
  nested_loops();
  branch_in_last_bundle();
  first_iteration_skip();
  branch_out_of_inner_loop();
  branch_before_body();
  loop_errors();
}

}  // namespace selftest
