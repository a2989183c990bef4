Frostburg-DSP
=============

.. toctree::
   :maxdepth: 2

   spec
   interface
   microarchitecture
   dmem
   verification
   design_review
   known_issues
