Solsona-LLC reference manual
============================

.. toctree::
   :maxdepth: 2

   interface
   overview
   slice_interfaces
   ingress
   tracker
   tagpipe
   data_mem
   relocation
   maintenance
   protocol_models
   verification
   performance
   timing
   design_review
   known_issues
