Petropolis-BDM
==============

Petropolis-BDM is an eight-carrier MF-TDMA burst demodulator and decoder for a regenerative
satellite payload, written in SystemVerilog for one 600 MHz clock. It fetches a burst time plan
from memory, demodulates QPSK, 8PSK and 16APSK bursts, decodes them with NR LDPC base graph 2,
and returns payloads on an AXI4-Stream and per-burst reports in a memory ring.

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
