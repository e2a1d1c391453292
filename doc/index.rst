Petropolis-BDM
==============

.. toctree::
   :maxdepth: 1

   interface
   registers
   specification
   units/ingest
   units/timeplan
   units/detect
   units/symdp
   units/demap
   units/ldpc
   units/output
   units/debug
   verification
   design_review
   known_issues
