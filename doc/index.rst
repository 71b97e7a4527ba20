Imphal-FMCW
===========

Imphal-FMCW holds three blocks for a 76 to 81 GHz imaging radar: a chirp
synthesizer controller, an interference detection and repair block for the
16 receive ADC streams, and a phase-calibration engine for a cascade of four
transceivers. Start with the interface specification, which is what you
program and observe for each block. The architecture and the designs of the
interference block and the cascade engine describe how the blocks are built,
and the unit notes go into each unit's pipeline and timing.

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
   cpc
   cpc_stream
   cpc_solve
   cpc_regs
   verification
   formal
   design_review
   known_issues
