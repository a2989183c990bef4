Frostburg-DSP
=============

.. toctree::
   :maxdepth: 2

   spec
   interface
   microarchitecture
   pixel
   dmem
   verification
   design_review
   known_issues
