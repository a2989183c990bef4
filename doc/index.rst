Frostburg-DSP
=============

.. toctree::
   :maxdepth: 2

   spec
   interface
   microarchitecture
   pixel
   dmem
   dma
   verification
   design_review
   known_issues
   tnr
   tnr_interface
   tnr_microarchitecture
   tnr_verification
