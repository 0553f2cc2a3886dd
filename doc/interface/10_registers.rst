Registers
---------

Firmware sees Latina-PMC as an APB4 slave with a 12-bit byte address and
32-bit data. Every register is one 32-bit word at a word-aligned address, and
``i_paddr[1:0]`` is ignored. The register header (``lat_pmc_regs.h``) gives
every address, reset value, access type, commit class and field of this map in
machine-readable form, and it is the reference when you script against the
block.

APB transfers
~~~~~~~~~~~~~

The slave has no wait states. A transfer is a setup phase (``i_psel`` high,
``i_penable`` low) followed by an access phase (``i_psel`` and ``i_penable``
high), each one cycle long.

* ``o_pready`` is ``i_psel & i_penable & i_rst_n``. It is high in every access
  phase outside reset and low in every reset cycle, so no transfer completes
  while the block is in reset.
* A read returns the register contents as they stand in the setup-phase cycle
  (the values loaded at the rising edge that starts that cycle). The data is
  held on ``o_prdata`` for the whole access phase. ``o_prdata`` is zero
  outside a read access phase and in an access phase that answers
  ``PSLVERR``.
* A write completes at the rising edge that ends its access phase. A read
  whose setup phase is the next cycle returns the new value, and a direct
  setting (see below) reaches its unit in that cycle.
* ``PSTRB`` is honoured on writes. A byte lane whose strobe is low keeps its
  value. For a shadowed register the lanes merge into the shadow copy, not the
  active copy. ``PSTRB`` is ignored on reads.
* Bits that a register does not implement read as zero and ignore writes.
* A transfer whose setup phase fell in a reset cycle answers ``PSLVERR`` in its
  access phase and changes nothing. A transfer whose setup phase is cycle 0
  (the first cycle after reset) is served normally.

``o_pslverr`` is driven in the access phase only, and only for the
conditions below. An access that answers ``PSLVERR`` changes no state at
all (no shadow, active copy, pending flag, status bit, holding register or
clear strobe).

.. list-table:: Refused transfers
   :header-rows: 1

   * - Condition
     - Read
     - Write
   * - Address unmapped or reserved (including per-domain entries beyond the
       build's domain count)
     - ``PSLVERR``
     - ``PSLVERR``
   * - ``i_pprot[0]`` low (unprivileged)
     - served
     - ``PSLVERR``
   * - Register is read-only (access RO)
     - served
     - ``PSLVERR``
   * - ``DVFS_VF`` while ``DVFS_CTRL.ENABLE`` is 1 or ``i_dvfs_busy`` is high in
       the access phase
     - served
     - ``PSLVERR``
   * - Shadow register of a commit group whose pending flag is set in the
       access phase
     - served
     - ``PSLVERR``
   * - ``WIN_SHORT_LEN`` or ``WIN_LONG_LEN`` whose value after the strobe merge
       would be zero
     - served
     - ``PSLVERR``
   * - Setup phase in reset
     - ``PSLVERR``
     - ``PSLVERR``

Access types
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Type
     - Read
     - Write
   * - RW
     - Returns the register. For a shadowed register, returns the active copy
     - Loads the register (or its shadow copy)
   * - RO
     - Returns the value
     - ``PSLVERR``
   * - W1C
     - Returns the sticky bits
     - A 1 in a strobed byte lane clears that bit, a 0 leaves it
   * - WO
     - Returns zero with no error
     - Performs the action

Where a unit event sets a W1C bit in the same cycle as a write clears it, the
set wins and the bit reads 1 afterwards.

Commit classes
~~~~~~~~~~~~~~

Every writable setting belongs to one class, shown in the register tables.

.. list-table::
   :header-rows: 1

   * - Class
     - Registers
     - Takes effect
   * - Direct
     - Droop, current and thermal limiter, DVFS control and VF table,
       interrupt enable, W1C registers
     - At the rising edge that ends the access phase
   * - Epoch
     - ``LIM_FAST_MW``, ``LIM_ENABLE``, ``CAP_*``, ``EST_*``, ``ALLOC_*``
       settings and tables
     - Epoch boundary after a commit
   * - Short
     - ``LIM_SHORT_MW``, ``AVG_SHORT_SHIFT``, ``WIN_SHORT_LEN``
     - Short-window boundary after a commit
   * - Long
     - ``LIM_LONG_MW``, ``AVG_LONG_SHIFT``, ``WIN_LONG_LEN``
     - Long-window boundary after a commit

A setting of the epoch, short or long class has a shadow copy and an active
copy, both reset to the value in the tables. A write loads the shadow copy
only. A read returns the active copy, which is the value the units use.

Writing ``LIM_COMMIT`` with bit 0 set (and ``i_pstrb[0]`` high) sets the
pending flags of all three groups (``LIM_PENDING`` bits 0 to 2) at the rising
edge that ends its access phase. A group applies when its boundary strobe
from the timebase (``o_epoch_start``, ``o_short_boundary`` or
``o_long_boundary``) is high in a cycle in which its pending flag is already
set. At the rising edge that ends that boundary cycle every shadow copy of the
group is loaded into its active copy and the pending flag clears. Units and
reads see the new active values from the cycle after the boundary.

These rules follow, and the bench checks them:

* A ``LIM_COMMIT`` write whose access phase is a boundary cycle of a group
  that is not pending sets the flag at the end of that cycle, so the group
  applies at its following boundary, never at this one.
* If a group is already pending, a ``LIM_COMMIT`` write leaves it pending and
  has no other effect. When that write falls in the group's boundary cycle,
  the group applies and its flag clears, and the write does not set it again.
* While a group is pending, a write to any of its shadow registers answers
  ``PSLVERR`` and changes nothing, so what applies is exactly the set that was
  committed. Writes to the other groups are not affected.
* A shadow write with no ``LIM_COMMIT`` never reaches the active copy.
* The short and long lengths that apply at a boundary set the distance to the
  next boundary of that window (see the timebase section).

Interrupts
~~~~~~~~~~

``IRQ_STATUS`` holds one sticky bit per source. A source sets its bit at the
rising edge that ends the cycle in which the event is seen. ``IRQ_ENABLE``
selects the bits that drive ``o_irq``. ``o_irq`` comes from a flop and equals
the OR of ``IRQ_STATUS & IRQ_ENABLE`` as both read in the same cycle, so it
rises in the cycle after the event and falls in the cycle after the
clearing write or the disabling write completes.

.. list-table:: IRQ_STATUS and IRQ_ENABLE bits
   :header-rows: 1

   * - Bit
     - Name
     - Set when
   * - 0
     - ``TLM_MISSING``
     - Any bit of the telemetry tree's missing-beat pulse is high
   * - 1
     - ``TLM_OOS``
     - Any bit of the telemetry tree's out-of-slot pulse is high
   * - 2
     - ``CAP_SAT_HI``
     - The capping controller's valid pulse is high with its high saturation
       flag high
   * - 3
     - ``CAP_SAT_LO``
     - The capping controller's valid pulse is high with its low saturation
       flag high
   * - 4
     - ``FLOOR_LIMIT``
     - The allocator's valid pulse is high with its floor-limit flag high
   * - 5
     - ``DVFS_ERR``
     - Any regulator or PLL domain error flag rises (high now, low in the
       previous cycle, low before cycle 0)
   * - 6
     - ``ACK_UNEXPECTED``
     - The DVFS sequencer's unexpected-acknowledge pulse is high
   * - 7
     - ``THERM_OVER``
     - Any cluster's thermal over-limit level rises (low in the previous cycle,
       low before cycle 0)
   * - 8
     - ``CUR_TRIP``
     - Any rail-current trip pulse is high
   * - 9
     - ``DRP_CROSS``
     - Any droop crossing pulse is high
   * - 10
     - ``EVT_OVERFLOW``
     - Reserved for droop event-log overflow. Never set in this release, but
       its enable bit is writable

``TLM_MISSING_LO``/``_HI`` and ``TLM_OOS_LO``/``_HI`` keep a sticky W1C bit
per core (core ``c`` in bit ``c`` of the low word for ``c < 32`` and bit
``c - 32`` of the high word), set by that core's pulse from the telemetry
tree.

64-bit values
~~~~~~~~~~~~~

``TIMEBASE``, ``WIN_SHORT_LAST``, ``WIN_SHORT_NEXT``, ``WIN_LONG_LAST``,
``WIN_LONG_NEXT`` and ``CAP_INTEG`` are read as a low and a high word. A
read of the low word returns bits 31 to 0 and, in the same setup-phase cycle,
copies bits 63 to 32 into that value's own holding register, which is what a
read of the high word returns. Read the low word first. The holding registers
reset to zero. ``CAP_INTEG`` is the 34-bit integrator sign-extended to 64
bits.

Domain errors
~~~~~~~~~~~~~

``DVFS_VREG_ERR_LO``/``_HI`` and ``DVFS_PLL_ERR_LO``/``_HI`` show the DVFS
sequencer's error flag of each voltage and frequency domain (domain ``d`` at
bit ``d`` of the low word for ``d < 32``, else bit ``d - 32`` of the high
word, bits at and above the build's domain count read zero). Writing 1 to a
bit asserts ``o_vreg_err_clr[d]`` or ``o_pll_err_clr[d]`` for exactly one
cycle, the access-phase cycle of the write, and the sequencer clears its flag
at the end of that cycle. A read whose setup phase is the next cycle sees the
bit clear unless the sequencer set it again. What happens when a clear and a
new error meet in one cycle is the DVFS sequencer's rule.

Register map
~~~~~~~~~~~~

Addresses are byte addresses. An array register ``NAME(i)`` has entry ``i``
at ``base + 4i``. A per-domain array has ``NA``, ``NV`` or ``NF`` entries as
the build gives (16, 4 or 16 in the rail build and 64 in the ivr build), and
the addresses above the last entry up to the end of the region are unmapped.
Every address not listed is unmapped. A table value is in the low bits of
its word.

.. list-table:: Control and status
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Class
     - Reset
     - Contents
   * - 0x000
     - ``ID``
     - RO
     - --
     - 0x4C415401
     - Block identifier
   * - 0x004
     - ``LIM_COMMIT``
     - WO
     - --
     - 0
     - [0] commit all three groups
   * - 0x008
     - ``LIM_PENDING``
     - RO
     - --
     - 0
     - [0] epoch, [1] short, [2] long group pending
   * - 0x00C
     - ``LOCK``
     - reserved
     - --
     - --
     - Reserved for lock bits, answers as unmapped in this release
   * - 0x010, 0x014
     - ``TIMEBASE_LO``, ``TIMEBASE_HI``
     - RO
     - --
     - 0
     - 64-bit timebase, the high word from the holding register
   * - 0x018, 0x01C
     - ``WIN_SHORT_LAST_LO``, ``_HI``
     - RO
     - --
     - 0
     - Cycle of the last short-window boundary
   * - 0x020, 0x024
     - ``WIN_SHORT_NEXT_LO``, ``_HI``
     - RO
     - --
     - 0x1000, 0
     - Cycle of the next short-window boundary
   * - 0x028, 0x02C
     - ``WIN_LONG_LAST_LO``, ``_HI``
     - RO
     - --
     - 0
     - Cycle of the last long-window boundary
   * - 0x030, 0x034
     - ``WIN_LONG_NEXT_LO``, ``_HI``
     - RO
     - --
     - 0x4000, 0
     - Cycle of the next long-window boundary
   * - 0x040
     - ``IRQ_STATUS``
     - W1C
     - --
     - 0
     - [10:0] interrupt sources
   * - 0x044
     - ``IRQ_ENABLE``
     - RW
     - Direct
     - 0
     - [10:0] interrupt enables
   * - 0x050, 0x054
     - ``TLM_MISSING_LO``, ``_HI``
     - W1C
     - --
     - 0
     - Missing-beat bit per core
   * - 0x058, 0x05C
     - ``TLM_OOS_LO``, ``_HI``
     - W1C
     - --
     - 0
     - Out-of-slot bit per core
   * - 0x060
     - ``RESULT_STATUS``
     - RO
     - --
     - 0
     - Set once the first result arrives: [0] estimator, [1] averager,
       [2] capping controller, [3] allocator

.. list-table:: Epoch results (live outputs of the units, held by them between updates)
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Contents
   * - 0x080
     - ``EST_TOTAL_MW``
     - RO
     - 0
     - [19:0] epoch power
   * - 0x084
     - ``EST_DYN_MW``
     - RO
     - 0
     - [19:0] dynamic part
   * - 0x088
     - ``EST_LEAK_MW``
     - RO
     - 0
     - [19:0] leakage part
   * - 0x08C
     - ``AVG_FAST_MW``
     - RO
     - 0
     - [19:0] fast-window average
   * - 0x090
     - ``AVG_SHORT_MW``
     - RO
     - 0
     - [19:0] short-window average
   * - 0x094
     - ``AVG_LONG_MW``
     - RO
     - 0
     - [19:0] long-window average
   * - 0x098
     - ``CAP_GRANT_MW``
     - RO
     - 0
     - [19:0] granted budget
   * - 0x09C, 0x0A0
     - ``CAP_INTEG_LO``, ``_HI``
     - RO
     - 0
     - Integrator, sign-extended to 64 bits
   * - 0x0A4
     - ``CAP_HEADROOM``
     - RO
     - 0
     - Minimum scaled headroom, 24-bit signed, sign-extended to 32 bits
   * - 0x0A8
     - ``CAP_STATUS``
     - RO
     - 0x1F
     - [4:0] binding limit index, [8] high saturation, [9] low saturation
   * - 0x0AC
     - ``ALLOC_FLOOR_SUM_MW``
     - RO
     - 0
     - [19:0] sum of the floors of present domains
   * - 0x0B0
     - ``ALLOC_STATUS``
     - RO
     - 0
     - [0] floor limit

.. list-table:: Limits, windows and capping
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Class
     - Reset
     - Contents
   * - 0x100
     - ``LIM_FAST_MW``
     - RW
     - Epoch
     - 200000 (0x30D40)
     - [19:0] fast limit (``limit_mw[0]``)
   * - 0x104
     - ``LIM_SHORT_MW``
     - RW
     - Short
     - 180000 (0x2BF20)
     - [19:0] short limit (``limit_mw[1]``)
   * - 0x108
     - ``LIM_LONG_MW``
     - RW
     - Long
     - 160000 (0x27100)
     - [19:0] long limit (``limit_mw[2]``)
   * - 0x10C
     - ``LIM_ENABLE``
     - RW
     - Epoch
     - 0x7
     - [22:0] enable per limit slot (0 to 2 power, 3 to 6 rail current,
       7 to 22 thermal)
   * - 0x110
     - ``WIN_SHORT_LEN``
     - RW
     - Short
     - 4
     - [7:0] short window in epochs, zero refused
   * - 0x114
     - ``WIN_LONG_LEN``
     - RW
     - Long
     - 16
     - [7:0] long window in epochs, zero refused
   * - 0x118
     - ``AVG_SHORT_SHIFT``
     - RW
     - Short
     - 1
     - [3:0] short EWMA shift
   * - 0x11C
     - ``AVG_LONG_SHIFT``
     - RW
     - Long
     - 3
     - [3:0] long EWMA shift
   * - 0x120
     - ``CAP_KP``
     - RW
     - Epoch
     - 0x0800
     - [15:0] proportional gain, Q4.12
   * - 0x124
     - ``CAP_KI``
     - RW
     - Epoch
     - 0x0400
     - [15:0] integral gain, Q4.12
   * - 0x128
     - ``CAP_MIN_MW``
     - RW
     - Epoch
     - 0
     - [19:0] lower grant clamp
   * - 0x12C
     - ``CAP_MAX_MW``
     - RW
     - Epoch
     - 0xFFFFF
     - [19:0] upper grant clamp
   * - 0x130
     - ``EST_DYN_SCALE``
     - RW
     - Epoch
     - 0
     - [15:0] dynamic scale
   * - 0x134
     - ``EST_LEAK_SCALE``
     - RW
     - Epoch
     - 0
     - [15:0] leakage scale
   * - 0x138
     - ``ALLOC_MANUAL``
     - RW
     - Epoch
     - 0
     - [0] manual P-state targets
   * - 0x180 + 4i
     - ``CAP_GAIN(i)``, i = 0 to 22
     - RW
     - Epoch
     - 0x0100
     - [15:0] headroom gain of limit slot i, Q8.8

.. list-table:: Estimator and allocator tables
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Class
     - Reset
     - Contents
   * - 0x200 + 4i
     - ``EST_WEIGHT(i)``, i = 8q + e, 0 to 127
     - RW
     - Epoch
     - 0
     - [11:0] weight of event e at voltage index q
   * - 0x400 + 4i
     - ``EST_LEAK(i)``, i = 8r + c, 0 to 127
     - RW
     - Epoch
     - 0
     - [15:0] leakage entry of row r (voltage) and column c (thermal)
   * - 0x600 + 4k
     - ``ALLOC_WEIGHT(k)``, k < NA
     - RW
     - Epoch
     - 128
     - [7:0] weight of allocation domain k
   * - 0x700 + 4k
     - ``ALLOC_FLOOR_MW(k)``, k < NA
     - RW
     - Epoch
     - 0
     - [15:0] floor of domain k
   * - 0x800 + 4k
     - ``ALLOC_CEIL_MW(k)``, k < NA
     - RW
     - Epoch
     - 0xFFFF
     - [15:0] ceiling of domain k
   * - 0x900 + 4k
     - ``ALLOC_MANUAL_TARGET(k)``, k < NA
     - RW
     - Epoch
     - 0
     - [3:0] manual P-state target of domain k
   * - 0xA00 + 4k
     - ``ALLOC_TARGET(k)``, k < NA
     - RO
     - --
     - 0
     - [3:0] allocator target of domain k
   * - 0xB00 + 4q
     - ``ALLOC_PCOEF(q)``, q = 0 to 15
     - RW
     - Epoch
     - 0
     - [15:0] dynamic power coefficient of P-state q
   * - 0xB40 + 4q
     - ``ALLOC_VSQ(q)``, q = 0 to 15
     - RW
     - Epoch
     - 0
     - [15:0] squared voltage of P-state q

.. list-table:: DVFS
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Class
     - Reset
     - Contents
   * - 0xB80 + 4q
     - ``DVFS_VF(q)``, q = 0 to 15
     - RW
     - Direct
     - vcode 0x50 + 8q, fcode 0x40 + 12q
     - [15:8] voltage code, [7:0] frequency code. Refused while enabled or busy
   * - 0xBC0
     - ``DVFS_CTRL``
     - RW
     - Direct
     - 0
     - [0] enable
   * - 0xBC4
     - ``DVFS_BOOT_PSTATE``
     - RW
     - Direct
     - 0
     - [3:0] boot P-state
   * - 0xBC8
     - ``DVFS_VREG_TIMEOUT``
     - RW
     - Direct
     - 2000
     - [15:0] regulator phase timeout in cycles
   * - 0xBCC
     - ``DVFS_PLL_TIMEOUT``
     - RW
     - Direct
     - 2000
     - [15:0] PLL phase timeout in cycles
   * - 0xBD0
     - ``DVFS_REQ_GAP``
     - RW
     - Direct
     - 300
     - [15:0] cycles a request stays low after a withdrawal or reset
   * - 0xBD4
     - ``DVFS_STATUS``
     - RO
     - --
     - 1
     - [0] busy
   * - 0xBD8, 0xBDC
     - ``DVFS_VREG_ERR_LO``, ``_HI``
     - W1C
     - --
     - 0
     - Regulator domain error flags
   * - 0xBE0, 0xBE4
     - ``DVFS_PLL_ERR_LO``, ``_HI``
     - W1C
     - --
     - 0
     - PLL domain error flags
   * - 0xC00 + 4d
     - ``DVFS_VIDX(d)``, d < NV
     - RO
     - --
     - 0
     - [3:0] acknowledged voltage index of voltage domain d
   * - 0xD00 + 4f
     - ``DVFS_FIDX(f)``, f < NF
     - RO
     - --
     - 0
     - [3:0] locked P-state of frequency domain f

The DVFS sequencer is busy for its start-up gap after reset, so
``DVFS_STATUS`` reads 1 from cycle 0 until the gap ends, and a ``DVFS_VF``
write in that time is refused.

The VF table resets to a table whose voltage and frequency codes both rise
strictly with the P-state, from 0x50 and 0x40 at P-state 0 to 0xC8 and 0xF4
at P-state 15.

.. list-table:: Droop
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Class
     - Reset
     - Contents
   * - 0xE00 + 4k
     - ``DRP_THRESH(k)``, k = 0 to 15
     - RW
     - Direct
     - 0x2420
     - [5:0] trip code, [13:8] re-arm code of cluster k
   * - 0xE40
     - ``DRP_FILTER``
     - RW
     - Direct
     - 0
     - [0] two-of-three filter on
   * - 0xE44
     - ``DRP_SCOPE``
     - RW
     - Direct
     - 0
     - [0] a trip throttles only its own group
   * - 0xE48
     - ``DRP_RELEASE_DWELL``
     - RW
     - Direct
     - 16
     - [15:0] cycles held on each release step
   * - 0xE50 + 4i
     - ``DRP_SEV_DEPTH(i)``, i = 0 to 5
     - RW
     - Direct
     - 4 (i + 1)
     - [5:0] depth below the trip code for severity level i + 2
   * - 0xE80
     - ``DRP_TRIPPED``
     - RO
     - --
     - 0
     - [15:0] cluster tripped
   * - 0xE84
     - ``DRP_GROUP_LEVEL``
     - RO
     - --
     - 0
     - Throttle level of group g in bits [4g+2:4g]
   * - 0xEC0 to 0xECC
     - ``DRP_EVENT_LOG``, ``DRP_EVENT_TS_LO``, ``DRP_EVENT_TS_HI``,
       ``DRP_EVENT_DROPPED``
     - reserved
     - --
     - --
     - Reserved for the droop event log, answer as unmapped in this release

With the reset thresholds every cluster trips at code 0x20 and re-arms at
0x24. A write of ``0x2A`` to ``DRP_THRESH(5)`` sets trip 0x2A and re-arm 0,
so cluster 5 re-arms at 0x2B, the trip code plus one.

.. list-table:: Current and thermal limiter
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Class
     - Reset
     - Contents
   * - 0xF00 + 4r
     - ``CT_CUR_LIMIT(r)``, r = 0 to 3
     - RW
     - Direct
     - 0xFFF
     - [11:0] current limit of rail r
   * - 0xF10
     - ``CT_TRIP_COUNT``
     - RW
     - Direct
     - 3
     - [3:0] consecutive over-limit samples to trip
   * - 0xF14
     - ``CT_RELEASE_COUNT``
     - RW
     - Direct
     - 2
     - [3:0] consecutive under-limit samples to release
   * - 0xF18
     - ``CT_CUR_LEVEL``
     - RW
     - Direct
     - 4
     - [2:0] throttle level of a current trip
   * - 0xF40 + 4k
     - ``CT_THERM_LIMIT(k)``, k = 0 to 15
     - RW
     - Direct
     - 0x3FF
     - [9:0] thermal limit of cluster k
   * - 0xF80 + 4r
     - ``CT_CUR_LATEST(r)``, r = 0 to 3
     - RO
     - --
     - 0
     - [11:0] latest current sample of rail r
   * - 0xF90
     - ``CT_THERM_OVER``
     - RO
     - --
     - 0
     - [15:0] thermal code above its limit, per cluster
   * - 0xF94
     - ``CT_CUR_HOLD``
     - RO
     - --
     - 0
     - [3:0] rail-current hold, per rail
   * - 0xFC0 + 4k
     - ``CT_THERM_LATEST(k)``, k = 0 to 15
     - RO
     - --
     - 0
     - [9:0] latest thermal code of cluster k

Results and status words read the units' outputs live, so their reset value
is the units' own reset value and they can change without a write. The
capping controller resets its binding index to 31, so ``CAP_STATUS`` reads
0x1F after reset. The header marks ``TIMEBASE_LO`` and ``DVFS_STATUS`` as
volatile, which means they change on their own from cycle 0 and their reset
value is the one seen in cycle 0. The
timebase and the window registers are described in the timebase section.
