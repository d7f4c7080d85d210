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
   boc
   trk
   lpa
   wipe
   fft
   icm
   det
   pk
   gpc
   ctl
   model
   verification
   formal
   layout
   design_review
   rtl_review
