Delmar IFU
==========

.. toctree::
   :maxdepth: 1

   interface
   microarchitecture
   bpu
   ftq
   icache
   miss_protocol
   prefetch
   itlb
   fence_mon
   deliver
   design_review
   verification
   reference_model
   programs
   formal
   coverage
   synthesis
