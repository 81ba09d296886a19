Demodulator interface specification
===================================

The demodulator takes one beam's complex baseband samples, which carry up to
eight MF-TDMA carriers, finds each burst that firmware has scheduled by its
unique word (UW), recovers its timing and carrier, and writes one signed 6-bit
LLR per byte to memory in the format that the engine reads. Firmware places
32-byte burst descriptors in a ring in memory and the block writes one 32-byte
report per descriptor to a second ring.

Clock and reset
---------------

Ports
-----

APB
---

Registers
---------

Descriptor
----------

Report
------

Time base and sample index
--------------------------

Front end
---------

Matched filter
--------------

Sample buffer
-------------

Acquisition
-----------

Timing recovery
---------------

Carrier recovery
----------------

LLRs and output
---------------

Burst flow and report order
---------------------------

Errors, abort and watchdog
--------------------------

Parity and error injection
--------------------------

Accesses that meet
------------------
