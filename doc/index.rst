===========
Alkanet-TSN
===========

.. toctree::
   :maxdepth: 2

   interface
   spec/lib
   spec/port_rx
   spec/fdb
   spec/psfp
   spec/ibuf
   spec/sched
   spec/xbar
   spec/obuf
   spec/tsel
   spec/port_tx
   spec/time
   spec/csr
   design_review
   verification
   formal
   synthesis
   layout
