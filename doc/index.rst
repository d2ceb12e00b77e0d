========================
Jember-DPI documentation
========================

Jember-DPI is a four-port 100GbE stateful inspection and selective-capture
block. The interface specification states what is seen at its ports and
registers, and the review table keeps the faults found in its plan.

.. toctree::
   :maxdepth: 2

   interface
   design_review
   flow_protocol
   formal
   physical
