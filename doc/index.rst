Lindy-LLC user guide
====================

Lindy-LLC is a 4 MiB memory-side last-level cache with four 256-bit AXI4
slave ports, four slices of 16 ways, eight way partitions committed at frame
boundaries, maintenance by partition or address range, a stash prefill
engine, consume-once reads and SECDED on the data array. You integrate it
from the interface specification, the register map and the integration
notes. The design notes describe each unit for the engineers who change it.

.. toctree::
   :maxdepth: 1
   :caption: Using the block

   interface
   registers
   integration

.. toctree::
   :maxdepth: 1
   :caption: Design notes

   port
   crossbar
   slice
   memory_side
   part_ctrl
   maintenance
   stash

.. toctree::
   :maxdepth: 1
   :caption: Verification

   test_plan
   protocol_model
   formal
   design_review
