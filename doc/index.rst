Frostburg-DSP
=============

.. toctree::
   :maxdepth: 2

   spec
   interface
   microarchitecture
   verification
   design_review
   known_issues
