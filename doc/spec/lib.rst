===============
Common library
===============

Every RAM, synchronizer and clock crossing of the block is an instance of the modules below. They keep the
units free of macro names and of hand-made crossings, and they carry the reset rules of a port.

Modules
=======

.. list-table::
   :header-rows: 1

   * - Module
     - Purpose
   * - ``alk_ram_sp``
     - Single-port RAM. Read data appears in the cycle after ``en`` with ``we`` low and holds until the next
       read.
   * - ``alk_ram_1r1w``
     - One read and one write port on one clock. Read data appears in the cycle after ``ren``. A read of the
       address written in the same cycle returns the old word.
   * - ``alk_sync_bit``
     - Two-flop synchronizer for levels. It has no reset.
   * - ``alk_sync_reset``
     - Reset synchronizer. The output is set at once by ``rst_in``, however short, and released on the third
       rising edge of ``clk`` after ``rst_in`` falls.
   * - ``alk_port_reset``
     - Resets of the two halves of a port (see below).
   * - ``alk_cdc_pulse``
     - Pulse crossing. Every source pulse gives one destination pulse.
   * - ``alk_cdc_bundle``
     - Bundle crossing with a handshake. ``dst_valid`` is a one-cycle pulse and ``dst_data`` holds the last
       bundle. The parameter ``RESET_VALUE`` is the value of the held bundle after reset.
   * - ``alk_async_fifo``
     - Asynchronous FIFO of 2\ :sup:`ADDR_W` words with gray-coded pointers and a first-word-fall-through read
       side. ``ADDR_W`` is at least 2.
   * - ``alk_fifo``
     - Synchronous first-word-fall-through FIFO of 2\ :sup:`ADDR_W` words with an occupancy count.
   * - ``alk_rr_arb``
     - Round-robin arbiter. The grant is combinational and one-hot. The requester at or after the pointer
       wins, and the pointer moves past the grant when ``advance`` is high.

RAM mapping
===========

Without the define ``ALK_ASAP7`` both RAMs are behavioural arrays. With it, an array of more than 4,096 bits
is built from the PDK's fakeram macros and a smaller one stays in flops. The single-port RAM is tiled from
one of the single-port macro shapes (256x256, 64x256, 2048x39, 256x32, 256x34, 256x128, 256x64, 512x8 and
128x64), and the 1R1W RAM from the fakeregfile shapes (128x64, 64x64 and 32x46), which have a read and a
write port. The shape with the smallest total macro area in the PDK's LEF is chosen, and the one with fewer
macros on a tie. Rows are selected by the upper address bits and columns are padded to the macro width. The
simulation models of the macros in ``rtl/lib/asap7`` are written from the pin lists of the LEF files and
follow the behaviour above. The structural check reads port-only declarations of the same macros instead.

Examples of the mapping:

.. list-table::
   :header-rows: 1

   * - Array
     - Macros
   * - 2,048 x 256, single port
     - 8 of 256x256
   * - 4,096 x 17, single port
     - 24 of 512x8
   * - 1,024 x 10, 1R1W
     - 8 of the 128x64 register file

Crossings
=========

The pulse crossing counts source pulses in a 4-bit gray counter that the destination follows, so pulses
closer together than a destination period are all delivered, one per destination cycle. At most seven pulses
may be outstanding, which limits bursts from a fast source to a slow destination.

The bundle crossing holds the bundle in the source domain, flips a request, and the destination copies the
bundle once it sees the request. ``src_ready`` is high again once the acknowledge has returned, about two
cycles of each clock later.

The asynchronous FIFO passes gray-coded pointers through two-flop synchronizers. ``wr_ready`` is low when
the FIFO is full and while the write half is in reset. ``rd_valid`` is low when it is empty and while the
read half is in reset.

Every crossing clears a half only while it also sees the other half in reset. A pointer or toggle that
returned to zero while the other half still ran would show that half stale data, free space or a false
request. Both halves of a crossing must therefore be reset by ``alk_port_reset`` (or by resets that overlap
the same way).

Port reset
==========

``alk_port_reset`` derives ``port_rst_core`` and ``port_rst_mac`` of a port from ``rst_core`` and the port's
``mac_rst``.

.. list-table::
   :header-rows: 1

   * - Rule
     - Guarantee
   * - Assertion
     - ``port_rst_core`` is high while ``rst_core`` is high and within one core cycle of any ``mac_rst`` pulse.
       ``port_rst_mac`` is high while ``mac_rst`` is high and within four MAC cycles of the core half entering
       reset.
   * - Overlap
     - Both halves are in reset together for at least two cycles of each clock.
   * - Release
     - The core half leaves reset only once both inputs are low. The MAC half leaves once ``mac_rst`` is low
       and the core has withdrawn its request, which it does only with both inputs low. The MAC half leaves
       first and the core half follows at least four core cycles after it has seen the MAC half out of reset.
   * - One pulse
     - A one-cycle pulse on either input resets each half exactly once.

The core half leads a four-phase handshake with the MAC half. A cause (``rst_core``, or ``mac_rst`` seen
through a reset synchronizer with an asynchronous set, so that a pulse of any length counts) raises the
request. The MAC half enters reset when it sees the request and raises the acknowledge after two MAC cycles
in reset. The core withdraws the request once it has seen the acknowledge with both inputs low. The MAC half
then drops the acknowledge and leaves reset, and the core half leaves reset once it has seen the acknowledge
low for four core cycles. Because the acknowledge follows the request alone, a request is never
acknowledged twice.

``mac_rst`` is the only reset that both halves see. It clears the request and the acknowledge at once,
asynchronously, so that neither synchronizer still holds a value from before the pulse when a half leaves
its own reset, however short the pulse and whatever the phase of the handshake. The core raises a new
request when its synchronized copy of ``mac_rst`` falls, and the MAC half stays in reset until that request
has been acknowledged and withdrawn. ``rst_core`` only raises or holds the request. Clearing the request on
``rst_core`` would leave the MAC half with an acknowledge that the core no longer expects.

A cause that arrives while the request is being withdrawn starts a new request as soon as the acknowledge
has fallen. If ``rst_core`` rose after the withdrawal, the MAC half is then out of reset for a few cycles
while the core half stays in reset, and it meets the overlap rule again in the new request.

The module has no reset besides its two inputs. When only ``rst_core`` is asserted at power-up, from a random
state of every flop, the port leaves reset and every later reset follows the rules, but the first release of
either half can come with less overlap. Asserting ``mac_rst`` at power-up as well gives the rules from the
first reset.

Tests
=====

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``lib_fifo``
     - Synchronous FIFO against a queue model with fill, drain and random phases.
   * - ``lib_async_fifo_fast_to_slow``, ``lib_async_fifo_slow_to_fast``
     - Asynchronous FIFO between unrelated clocks with random valid and ready, and one-cycle port resets of
       either side in mid-traffic. Nothing is left or delivered after a reset.
   * - ``lib_cdc``
     - Bundle and pulse crossings in both directions, bursts of pulses, and port resets in mid-traffic.
   * - ``lib_port_reset``, ``lib_port_reset_fast_mac``
     - One-cycle and long pulses on each side, random mixtures, and a MAC clock faster than the core. A
       ``mac_rst`` shorter than a MAC cycle lands just after each MAC edge of a core-led reset, and a
       one-cycle ``rst_core`` follows the release after 0 to 8 core cycles.
   * - ``lib_port_reset_random_init``
     - The same checks from a random state of every flop of the module, with only ``rst_core`` asserted at
       power-up.
   * - ``lib_rr_arb``
     - Grants against a pointer model for 5 and 16 requesters, exact fairness under full load and a bound on
       the wait under random load.
   * - ``lib_ram``, ``lib_ram_asap7``
     - Both RAMs against an array model, behavioural and mapped to macros, including same-address reads and
       writes.
