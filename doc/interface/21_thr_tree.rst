Throttle distribution tree
--------------------------

The throttle distribution tree (``lat_thr_tree``) carries one word a cycle
from a single input to the 64 core ports. It is the 4-ary 3-stage butterfly
seen from one input, with destination-tag routing as described in
*Principles and Practices of Interconnection Networks* (Dally and Towles),
chapter 2, section 2.3. Each stage has one register per node and consumes
two bits of the 6-bit core address, most significant first.

.. list-table:: Tree stages
   :header-rows: 1

   * - Stage
     - Registers
     - Node ``n`` serves
     - Address bits consumed
   * - 1
     - 4
     - throttle group ``n`` (cores ``16n`` to ``16n+15``)
     - ``dest[5:4]``
   * - 2
     - 16
     - cluster ``n`` (cores ``4n`` to ``4n+3``)
     - ``dest[3:2]``
   * - 3
     - 64
     - core ``n`` (the core port registers)
     - ``dest[1:0]``

A word that enters the tree in cycle ``t`` is registered by stage 1 at the
end of ``t`` and is visible at the core ports in cycle ``t+3``. The word has
three lanes that move side by side. No lane waits for another, and nothing
in the tree stalls.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_thr_level``
     - in
     - 4 x 3
     - Throttle level per group, sampled every cycle
   * - ``i_epoch``
     - in
     - 1
     - Epoch strobe, high at epoch cycle 0
   * - ``i_ps_req``
     - in
     - ``NREQ``
     - P-state request per requester, held until granted
   * - ``i_ps_cmd``
     - in
     - ``NREQ`` x ``ps_cmd_t``
     - P-state command per requester, held with its request
   * - ``o_ps_gnt``
     - out
     - ``NREQ``
     - Grant, combinational, at most one bit high
   * - ``o_core_thr_level``
     - out
     - 64 x 3
     - Held throttle level per core
   * - ``o_core_thr_update``
     - out
     - 64
     - High in the cycle the core's throttle level changes
   * - ``o_core_pstate``
     - out
     - 64 x 4
     - Held P-state code per core
   * - ``o_core_pstate_update``
     - out
     - 64
     - High in the cycle a P-state command lands at the core
   * - ``o_core_epoch``
     - out
     - 64
     - Epoch strobe per core

``NREQ`` is the number of frequency domains ``NF`` (16 in the rail build, 64
in the ivr build). Every core output is a register of stage 3. Reset clears
every tree register, so all core outputs are 0 in the first cycle after
reset and the pipeline holds no word from before the reset.

Throttle lane
~~~~~~~~~~~~~

Stage 1 node ``g`` registers ``i_thr_level[g]`` every cycle. Stage 2 node
``k`` copies the level of stage 1 node ``k >> 2``, and core port ``c`` copies
the level of stage 2 node ``c >> 2``. The core level is

``o_core_thr_level[c](t) = i_thr_level[c >> 4](t - 3)``

when ``i_rst_n`` was high in each of the cycles ``t-3`` to ``t-1``, and 0
otherwise. The same rule, with 0 for a cycle touched by reset, holds for the
other two lanes.

``o_core_thr_update[c]`` is high in exactly the cycles where
``o_core_thr_level[c]`` differs from its value in the previous cycle. It is
0 in the first cycle after reset. Because the lower stages broadcast, every
core of a group changes level in the same cycle.

P-state lane
~~~~~~~~~~~~

A round-robin arbiter in front of stage 1 serves the ``NREQ`` requesters.
A requester raises ``i_ps_req[r]`` with its command on ``i_ps_cmd[r]`` and
must hold both unchanged until the cycle in which ``o_ps_gnt[r]`` is high.
It may drop the request in the grant cycle or present a new command in the
next cycle. The ``valid`` field of ``i_ps_cmd`` is ignored, because the
request bit is what counts.

The arbiter keeps a pointer ``ptr`` (reset 0). In each cycle it grants the
first requester at or after the pointer in the cyclic order ``ptr``,
``ptr+1``, ..., ``NREQ-1``, 0, ..., ``ptr-1``. In a cycle with a grant to
``r`` the pointer becomes ``(r + 1) mod NREQ``. In a cycle without a request
the pointer holds. ``o_ps_gnt`` is a function of ``i_ps_req``, the pointer
and ``i_rst_n`` only, so it is combinational from the requests. It is 0
while ``i_rst_n`` is low. A requester that holds its request is therefore
granted at the latest in the ``NREQ``-th cycle of its request, after at most
``NREQ-1`` grants to others. A command lost to a reset in the cycles after
its grant is not sent again by the tree.

The granted command enters stage 1 in its grant cycle ``t`` and lands at
every addressed core in cycle ``t+3``. At most one command enters a cycle,
so at most one command lands a cycle and two commands never meet at a
core. A command addresses these cores:

.. list-table:: P-state addressing
   :header-rows: 1

   * - ``mode``
     - Cores addressed
   * - ``PS_MODE_CORE`` (0)
     - Core ``dest``
   * - ``PS_MODE_CLUSTER`` (1)
     - Cores ``4*dest[5:2]`` to ``4*dest[5:2]+3``, ``dest[1:0]`` ignored
   * - ``PS_MODE_GROUP`` (2)
     - Every core of each group ``g`` with ``group_mask[g]`` set, ``dest`` ignored
   * - ``PS_MODE_BCAST`` (3)
     - All 64 cores, ``dest`` and ``group_mask`` ignored

``group_mask`` is ignored in every mode but ``PS_MODE_GROUP``. A group
command with an empty mask addresses no core.

In cycle ``t+3`` every addressed core has ``o_core_pstate_update[c]`` high
and ``o_core_pstate[c]`` equal to the command's ``pstate``. Every other core
keeps its code, and its update bit stays low. A command that repeats the
code a core already holds still raises its update bit. Only the valid bit of
an addressed node moves down the tree, so an unaddressed port never pulses.

Epoch lane
~~~~~~~~~~

``i_epoch`` passes through the three stages unchanged, so
``o_core_epoch[c](t) = i_epoch(t - 3)`` for every core. With ``i_epoch`` driven by the epoch start,
``o_core_epoch`` is high at epoch cycle 3 at all 64 cores.

Assertions and proof
~~~~~~~~~~~~~~~~~~~~

The module asserts that the grant is one-hot or zero and only goes to a
requester, that a request held without a grant keeps its command, that each
port's update bits follow its stage 3 registers, and that every port lands
a command exactly three cycles after its grant.

The formal proof runs the tree with its arbiter at the size of each build
(``NREQ`` 16 for rail, 64 for ivr). It proves that a command granted in
cycle ``t`` reaches every addressed port with its code at ``t+3`` and no
other port, that the throttle level and epoch strobe reach every port three
cycles after they enter, that the grant is exactly the round-robin choice
described above, and that a held request waits fewer than ``NREQ`` cycles.
It is an unbounded proof by k-induction of depth 6 (``smtbmc`` with
``yices``), helped by two invariants that tie the arbiter's pointer to the
wait count.
