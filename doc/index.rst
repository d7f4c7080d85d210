Mindelo-GNSS baseband
=====================

.. toctree::
   :maxdepth: 1

   overview
   interface
   internal
   lib
   fe
   snap
   cgen
   trk
   lpa
   wipe
   fft
   det
   pk
   ctl
   model
   verification
   formal
   design_review
