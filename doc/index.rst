Novara-SPS single-pulse search
==============================

Novara-SPS searches beamformed filterbank data for dispersed radio pulses in
real time. It cleans the samples, dedisperses them with a fast
dispersion-measure transform at three time resolutions, runs a boxcar bank on
every dispersion-measure row, groups the hits into events and writes one
candidate per event to a ring in host memory. A trigger record leaves for the
baseband buffer as soon as an event crosses the trigger threshold.

.. toctree::
   :maxdepth: 2

   design
   input
   cleaning
   transform
   search
   memory
   errors
   budgets
   interface
   implementation
   design_review
   test_plan
