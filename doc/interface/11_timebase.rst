Timebase and window boundaries
------------------------------

The timebase unit (``lat_timebase``) counts controller cycles and marks the
epoch and window boundaries that every other unit and the commit logic
follow. All of its outputs come from flops or from an equality compare of
flops, and none depends on an APB access.

.. list-table:: Timebase outputs
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``o_timebase``
     - 64
     - Cycle count, 0 in every reset cycle after the first reset edge and in
       cycle 0, then one higher every cycle
   * - ``o_epoch_cycle``
     - 10
     - ``o_timebase[9:0]``
   * - ``o_epoch_start``
     - 1
     - ``o_epoch_cycle == 0``
   * - ``o_short_boundary``, ``o_long_boundary``
     - 1
     - ``o_timebase == o_short_next`` (and likewise for the long window)
   * - ``o_short_last``, ``o_long_last``
     - 64
     - Cycle of the last boundary of the window, 0 before the first
   * - ``o_short_next``, ``o_long_next``
     - 64
     - Cycle of the next boundary of the window

The timebase never wraps in practice (2^64 cycles). Note that
``o_epoch_start`` is high during reset, because the timebase reads 0 there.
Every other unit is held in reset at the same time, so this has no effect.

Window boundaries
~~~~~~~~~~~~~~~~~

Each window keeps the cycle numbers of its last and next boundary. After
reset the last boundary is 0 and the next is the reset length times 1,024
(4,096 for the short window and 16,384 for the long window). A boundary is
the cycle ``T`` in which the timebase equals the next boundary. The steps
that follow a short-window boundary at ``T`` are below, and the long window
works the same way.

.. list-table:: Boundary update
   :header-rows: 1

   * - Cycle
     - Step
   * - ``T``
     - ``o_short_boundary`` high. The register block loads a committed short
       group at the end of this cycle
   * - ``T + 1``
     - ``o_short_last`` reads ``T``. The length in force (``win_cfg.short_len``
       as the register block drives it in this cycle) is read
   * - ``T + 3``
     - ``o_short_next`` reads ``T + 1024 * length``

In cycles ``T + 1`` and ``T + 2`` ``o_short_next`` still reads ``T``. The
length is at least 1, so the next boundary is at least 1,024 cycles away and
the update is always done before it. The arithmetic is exact 64-bit, so the
boundaries never drift. A length committed at ``T`` is the one read at
``T + 1``, so the window that starts at ``T`` already has the new length.

The ``WIN_*`` registers read these values live, so a read whose setup phase
is ``T + 1`` or ``T + 2`` returns ``T`` for both the last and the next
boundary.

Synchronizer
~~~~~~~~~~~~

``i_vreg_ack`` and ``i_pll_ack`` pass a two-flop synchronizer
(``lat_sync``) that resets to 0. A level on the port at cycle ``t`` is seen
by the DVFS sequencer from cycle ``t + 2``.
