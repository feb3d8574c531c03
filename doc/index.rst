Lindy-LLC user guide
====================

Lindy-LLC is a 4 MiB memory-side last-level cache with four 256-bit AXI4
slave ports, four slices of 16 ways, eight way partitions committed at frame
boundaries, maintenance by partition or address range, a stash prefill
engine, consume-once reads and SECDED on the data array. You integrate it
from the interface specification, the register map and the integration
notes. The design notes describe each unit for the engineers who change it.

The DRAM controller below the cache takes its four memory-side ports and
drives two LPDDR4/LPDDR4X channels through DFI, with four frequency sets that
software switches at run time. Its interface specification holds its ports,
registers and operations.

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

.. toctree::
   :maxdepth: 1
   :caption: DRAM controller

   dmc_interface
   dmc_port
   dmc_queue
   dmc_sched
   dmc_dfi
   dmc_seq
   dmc_test_plan
   dmc_system_test
   dmc_protocol_model
