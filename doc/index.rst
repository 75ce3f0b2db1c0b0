Doric-DCLS
==========

.. toctree::
   :maxdepth: 2

   design
   interface
   design_review
   protocol_model
   verification
   fault_report
   formal
   coverage
   implementation
