Horntail-DCOH
=============

.. toctree::
   :maxdepth: 2

   interface
   microarchitecture
   protocol_models
   design_review
   verification
