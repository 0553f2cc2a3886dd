Telemetry collection tree
-------------------------

The telemetry collection tree (``lat_tlm_tree``) gathers the event counts of
the 64 cores into one beat a cycle for the estimator. It is the reverse of
the throttle tree, a radix-4 concentrator with three stages and two
registers per stage. Every core owns four fixed slots in each epoch, and
every node selects its input from the slot counter, so two beats can never
meet at a node and no beat is dropped.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_epoch_cycle``
     - in
     - 10
     - Epoch cycle from the timebase, counts up by one every cycle
   * - ``i_tlm_valid``
     - in
     - 64
     - Beat valid per core
   * - ``i_tlm_data``
     - in
     - 64 x 32
     - Beat data per core, events ``2b`` in ``[15:0]`` and ``2b+1`` in ``[31:16]``
   * - ``i_core_pg``
     - in
     - 64
     - Core power-gated
   * - ``o_beat``
     - out
     - ``tlm_beat_t``
     - Beat at the root: ``valid``, ``slot`` (8), ``absent``, ``data`` (32)
   * - ``o_missing``
     - out
     - 64
     - One-cycle pulse per missing beat of a core
   * - ``o_oos``
     - out
     - 64
     - One-cycle pulse per out-of-slot valid of a core

Slots
~~~~~

A slot cycle is an epoch cycle ``e`` with ``16 <= e <= 271``. Its slot is
``s = e - 16`` (0 to 255), owned by core ``c = s >> 2`` for its beat
``b = s & 3``. In the slot cycle the tree samples the owner's inputs and
forms the beat of slot ``s``:

.. list-table:: Beat formed in slot cycle ``e``
   :header-rows: 1

   * - ``i_core_pg[c]``
     - ``i_tlm_valid[c]``
     - ``absent``
     - ``data``
     - Error pulse in cycle ``e+1``
   * - 1
     - any
     - 1
     - 0
     - none
   * - 0
     - 1
     - 0
     - ``i_tlm_data[c]``
     - none
   * - 0
     - 0
     - 0
     - 0
     - ``o_missing[c]``

The beat leaves the root six cycles after its slot cycle. In epoch cycle
``22 + s`` the root shows ``o_beat.valid = 1``, ``o_beat.slot = s`` and the
beat's ``absent`` and ``data``. Every slot of every epoch is delivered this
way, whether the beat is present, absent or missing, so the root carries
exactly 256 beats in slot order at epoch cycles 22 to 277. In every other
cycle every field of ``o_beat`` is 0.

This meets the hop-plus-serialization budget of 3 hops of 2 cycles plus 256
beats at one beat a cycle, 262 cycles from the first slot at a leaf (epoch
cycle 16) to the last beat at the root (epoch cycle 277).

Errors
~~~~~~

A valid from core ``c`` in a cycle ``e`` that is not one of its own four
slot cycles (``16 + 4c`` to ``16 + 4c + 3``) is ignored and raises
``o_oos[c]`` in cycle ``e+1``. This holds whatever ``i_core_pg[c]`` is and
outside the slot window too. Data is taken only when the valid is high in
the core's own slot. A valid from a power-gated core in its own slot is
ignored and raises no error, because the beat is absent. ``o_missing[c]`` and
``o_oos[c]`` can each pulse up to four times an epoch, and several cores can
raise ``o_oos`` in the same cycle.

Reset
~~~~~

Reset clears every tree register, so every output is 0 in the first cycle
after reset. Inputs are ignored while ``i_rst_n`` is low. A beat is lost if
``i_rst_n`` is low in any cycle from its slot cycle ``e`` to ``e+5``. Because
the timebase restarts with the tree, the first epoch after a reset delivers
all 256 slots again.

Assertions and proof
~~~~~~~~~~~~~~~~~~~~

The module asserts that a root beat appears only at epoch cycles 22 to 277,
with the slot equal to the epoch cycle minus 22, and that every slot cycle
is followed by a root beat six cycles later. Together these are the
simulation form of the exactly-once and in-order properties, and they keep
the epoch chain idle long before the next boundary. The module also asserts
that the epoch cycle input counts up by one every cycle after reset.

The formal proof drives the tree with a full 1,024-cycle epoch counter that
is reset with it, and lets reset rise and fall at any time. For an
arbitrary slot it proves that the slot is delivered exactly once in every
epoch (counted at epoch cycle 1023) with the absent flag and data formed in
its slot cycle, that beats leave the root in strictly increasing slot
order, and that ``o_missing`` and ``o_oos`` of every core follow the rules
above. It is an unbounded proof by k-induction of depth 4 (``smtbmc`` with
``yices``), helped by invariants that give the slot tag and the one live
node at every register level as a function of the epoch cycle.
