DRAM controller system test
===========================

The system testbench ``dv/sys/tb_sys.sv`` places the cache and the DRAM
controller together as they are used. The cache ``lnd_llc`` runs at 16 sets
per slice, and its four memory-side AXI4 masters drive the controller's four
slave ports directly. The cache's clock is the controller's ``aclk`` at
2.604 ns (384 MHz), and one reset serves the cache and ``aresetn``. The
controller inputs that the cache does not drive (``AxLOCK``, ``AxQOS`` and
``AxREGION``) are tied to zero. Behind the DFI sit the PHY model and the two
LPDDR4 channel models of the controller's own testbench.

Four copies of the cache's AXI4 master model drive the cache ports with the
traffic of the cache's top-level random test: INCR, WRAP and FIXED bursts,
narrow and unaligned beats, IDs, exclusive accesses, stash writes over whole
lines and consume-once reads. The cache's APB master and frame-sync generator
are connected as in the cache's top-level testbench. A second APB master
programs the controller.

Set-up
~~~~~~

After both resets are released, the testbench programs only the 4266 set (F0)
with the figures of the controller's test plan, ``INIT_WAIT`` of one unit for
both waits and ``INIT_RESPONSE`` of 24 DFI clocks, and runs initialization
before any traffic.

.. list-table::
   :header-rows: 1

   * - Register
     - Value
   * - ``CONFIG``
     - ``WINDOW_BASE`` 1, ``ROW17`` 0, so the window is 0x8000_0000 to
       0xFFFF_FFFF
   * - ``WR_MARKS``
     - high 24, low 8, batch budget 200
   * - ``SCHED_LIMITS``
     - age limit 64
   * - ``ZQ_INTERVAL``, ``MR4_INTERVAL``
     - 200 and 16
   * - ``PAGE_IDLE``, ``POWER_IDLE``, ``CTRLUPD_INTERVAL``
     - 0 (off), except in ``random_ops``

The traffic windows of the cache's random test are placed at the window base:
ports 0 and 1 use 64 KiB from the base, port 2 uses 64 KiB from 32 KiB above
it, and port 3 uses 16 KiB from the same point. The cache holds 1,024 lines,
so the traffic evicts and refills lines all the time.

Checking
~~~~~~~~

The cache's reference model and its DRAM image hold the expected data. Before
the traffic starts, the testbench loads every line of the windows (1,536
lines) into the image with the device model's initial content, so that both
agree on unwritten bytes. Checks are made at three places:

.. list-table::
   :header-rows: 1

   * - Place
     - Check
   * - Cache ports
     - Every read byte against the reference model, by the master models,
       as in the cache's top-level testbench
   * - Controller ports
     - Every fill is one line (INCR, two beats of 32 bytes, aligned) inside
       the window. Each returned byte must equal the image's byte at the AR
       handshake, or the byte of a write-back to the line that was in flight
       during the read and whose last W beat came first. R returns OKAY,
       RLAST on the second beat, and lines of one ID in AR order. Each
       write-back answers OKAY in the order of its ID and is written into the
       image at its B
   * - DFI
     - The device and PHY models check every timing rule, the bank state,
       the refresh debt and the command encoding, and report no error

At the end, with the system quiet, the testbench compares the memory of both
device models with the image on every line, checks that the devices hold
exactly the lines that write-backs with strobes reached, and reads
``STATUS``, ``IRQ_STATUS`` and the ``REFRESHES`` counters. No fill may come
for a line outside the preloaded range. Every fill compared and every
write-back answered counts as one check in the closing line
``tb_sys: N passed, N failed``. A watchdog (``+max_cycles``, 300,000 cycles by
default) ends a hung run, and it prints the fills and write-backs still open
at the controller and the controller's ``STATUS``.

Tests
~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - What it runs
   * - ``random``
     - 100 bursts a port with full R and B readiness, 400 with gaps and R
       and B ready 60% of the time, then 100 more, each phase run until the
       system is quiet
   * - ``random_parts``
     - The same, after masks of eight partitions are committed by a
       frame-sync pulse, with every partition in use
   * - ``random_ops``
     - The same with ``POWER_IDLE.PD`` 16, ``POWER_IDLE.SR`` 2,
       ``PAGE_IDLE`` 32 and ``CTRLUPD_INTERVAL`` 16, 1,500 idle cycles
       between the phases, and a PHY update on alternate channels every
       2,500 cycles. ``SR_COUNT`` must equal the device's count of SRE, and
       PHY and controller updates must have run

Plusargs change the run: ``+txns`` (bursts a port in the middle phase),
``+stash_pct``, ``+consume_pct``, ``+mr4_interval``, ``+zq_interval``,
``+ctrlupd_interval``, ``+page_idle``, ``+pd_idle`` and ``+all_bank``.

You run a test in the simulator with the file list ``dv/sys/tb_sys.f``, top
``tb_sys`` and the plusarg, for example ``+test=random`` with seed 1, as
``dv/regress.py`` does. Verilator 5.052 builds the same testbench with
``--binary --timing --assert``.
