Imphal-FMCW
===========

Imphal-FMCW is a chirp synthesizer controller for a 76 to 81 GHz imaging
radar. Start with the interface specification, which is what you program and
observe. The architecture describes how the block is built, and the unit
notes go into each unit's pipeline and timing.

.. toctree::
   :maxdepth: 1

   interface
   architecture
   regs
   seq
   pd_cal
   mash
   mon
   ifm
   verification
   formal
   design_review
   known_issues
