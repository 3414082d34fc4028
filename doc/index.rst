Holyhead-BDM
============

.. toctree::
   :maxdepth: 2

   overview
   interface
   control
   frontend
   timing
   acquisition
   tracking
   deinterleaver
   decoder
   output
   model
   verification
   synthesis
   design_review
