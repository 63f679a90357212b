Registers
=========

The host reaches the block through an APB4 slave in wci_ctl with a 16-bit byte address and 32-bit data.
The address space holds the live registers, one register block per unit and the unit-owned tables.

.. list-table::
   :header-rows: 1

   * - Address
     - Content
     - Wait states
   * - 0x0000 to 0x0047
     - Live registers
     - none
   * - 0x0100 + 0x20 b + 4 k
     - Word k of register block b
     - none
   * - 0x1000 to 0x6FFF
     - Tables of wci_env, wci_sel, wci_map, wci_stim, wci_link and wci_aco
     - until the unit answers
   * - 0x8000 to 0xBFFF
     - Tree images of wci_tree
     - until the unit answers
   * - any other address
     - Unmapped
     - none

Transfers
---------

Address bits 1:0 and ``pprot_i`` are ignored. wci_ctl decodes a transfer in the first cycle in which
``psel_i`` is high, normally the setup cycle. A register transfer then completes with ``pready_o`` high in
the following cycle, so register accesses have no wait states. A read returns the register contents of the
decode cycle. A write takes effect at the clock edge that ends the access cycle in which ``pready_o`` is
high. ``prdata_o`` is zero for writes and for every transfer that ends with ``pslverr_o``.

A transfer ends with ``pslverr_o`` high, and has no effect, in these cases:

* an unmapped address, including a word past the word count of a register block,
* a write to a read-only register,
* a table write with ``pstrb_i`` other than 0xF,
* a table access that the owning unit answers with an error.

Register writes honour the byte strobes. A byte whose strobe is low keeps its value, and a command or
clear bit in such a byte has no effect. Reads ignore ``pstrb_i``.

``pready_o`` is low while the synchronized reset is asserted, so no transfer completes in reset. A reset in
the middle of a transfer abandons it: a register write that has not reached its final edge has no effect
and a pending table request is withdrawn. A transfer whose setup cycle is the first cycle after reset
completes normally. If ``psel_i`` and ``penable_i`` are both already high in that first cycle, the
transfer is decoded in that cycle, so a register transfer completes one cycle later with one wait state.

Live registers
--------------

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Content
   * - 0x00
     - ID
     - RO
     - 0x57430100
     - Block identification
   * - 0x04
     - BUILD
     - RO
     - build
     - Build parameters
   * - 0x08
     - CTRL
     - RW
     - 0
     - Commit, image swap and telemetry requests
   * - 0x0C
     - STATUS
     - RO
     - 0x00000001
     - Path and unit status
   * - 0x10
     - IRQ_STATUS
     - W1C
     - 0
     - Sticky interrupt status
   * - 0x14
     - IRQ_ENABLE
     - RW
     - 0
     - Interrupt enables
   * - 0x18
     - CLEAR
     - WO
     - 0
     - Clears of sticky unit state, reads as 0
   * - 0x1C
     - DROP_COUNT
     - RO
     - 0
     - Dropped frames
   * - 0x20
     - FRAME_COUNT
     - RO
     - 0
     - Analysis frames started
   * - 0x24
     - SEQUENCE
     - RO
     - 0
     - Forward-link sequence number from wci_link
   * - 0x28
     - FAULT
     - RO
     - 0
     - Sticky electrode faults from wci_link, bit e for electrode e
   * - 0x2C
     - COMPLIANCE
     - RO
     - 0
     - Sticky compliance flags from wci_link, bit e for electrode e
   * - 0x30
     - TELEMETRY
     - RO
     - 0
     - Telemetry results
   * - 0x34
     - BIL_PHASE
     - RO
     - 0
     - Phase error of the last steering message from wci_bil, in cycles
   * - 0x38
     - BIL_FREQ
     - RO
     - 0
     - Frequency word of wci_bil, in 2^-16 cycles per sample
   * - 0x3C
     - BIL_DISCARD
     - RO
     - 0
     - Discarded radio bursts
   * - 0x40
     - BIL_PEER
     - RO
     - 0
     - Last valid message of the other processor
   * - 0x44
     - ACO_STATUS
     - RO
     - 0
     - Acoustic output status and clip count

Bits not listed in the field tables read as zero and ignore writes. The registers SEQUENCE, FAULT,
COMPLIANCE, BIL_PHASE, BIL_FREQ and BIL_PEER and the unit status bits of STATUS and CTRL show the unit
outputs in the decode cycle. Their values after reset are those of the units.

BUILD
~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Name
     - Large
     - Small
   * - 0
     - SMALL
     - 0
     - 1
   * - 1
     - BEAMFORMER
     - 1
     - 0
   * - 2
     - ACCESSORY
     - 1
     - 0
   * - 3
     - TREE_SRAM
     - 1
     - 0
   * - 7:4
     - MICROPHONES
     - 2
     - 1
   * - 15:8
     - CHANNELS
     - 22
     - 16
   * - 23:16
     - ELECTRODES
     - 22
     - 16
   * - 27:24
     - TREES
     - 8
     - 4
   * - 31:28
     - STRATEGIES
     - 8
     - 4

CTRL
~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Name
     - Write
     - Read
   * - 0
     - COMMIT
     - 1 requests a commit at the next boundary
     - Commit pending
   * - 1
     - SWAP
     - 1 requests a tree image swap (``command_o.swap_request``)
     - Swap pending in wci_tree
   * - 2
     - TELEMETRY
     - 1 requests telemetry of electrode ELECTRODE (``command_o.telemetry_request``)
     - 0
   * - 12:8
     - ELECTRODE
     - Electrode for telemetry requests, stored
     - Stored value

A telemetry request uses ELECTRODE as it is after the same write, so one write with both bytes strobed
sets the electrode and requests it. ``command_o.telemetry_electrode`` always shows ELECTRODE.

STATUS
~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Name
     - Source
   * - 0
     - ASLEEP
     - Analysis path asleep (``tick.asleep``)
   * - 1
     - STIMULATING
     - ``stim_status_i.stimulating``
   * - 2
     - LOCKOUT
     - ``stim_status_i.lockout``
   * - 3
     - FADING
     - ``strategy_i.fading``
   * - 6:4
     - STRATEGY
     - ``strategy_i.active``
   * - 8
     - COMMIT_PENDING
     - Commit requested and not yet applied
   * - 9
     - SWAP_PENDING
     - ``tree_status_i.swap_pending``
   * - 10
     - ACTIVE_IMAGE
     - ``tree_status_i.active_image``
   * - 11
     - IMAGE_ERROR
     - ``tree_status_i.image_error``
   * - 12
     - OVERFLOW
     - ``fft_status_i.overflow``
   * - 13
     - TELEMETRY_FAILURE
     - ``link_status_i.telemetry_failure``
   * - 14
     - BIL_LOCKED
     - ``bil_status_i.locked``

IRQ_STATUS and IRQ_ENABLE
~~~~~~~~~~~~~~~~~~~~~~~~~

Bit i of both registers belongs to the event in the table. A status bit is set in the cycle after its event
pulse and stays set until the host writes a one to it. ``irq_o`` is a flop that is high exactly when
(IRQ_STATUS and IRQ_ENABLE) is not zero, so it changes in the same cycle as the register bits.

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Event
   * - 0
     - IMAGE_ERROR
     - ``tree_status_i.error_event``
   * - 1
     - CHECKER
     - ``stim_status_i.violation_event``
   * - 2
     - TELEMETRY
     - ``link_status_i.telemetry_event``
   * - 3
     - COMPLIANCE
     - ``link_status_i.compliance_event``
   * - 4
     - FAULT
     - ``link_status_i.fault_event``
   * - 5
     - DROP
     - ``link_status_i.drop_event``
   * - 6
     - OVERFLOW
     - ``fft_status_i.overflow_event``
   * - 7
     - BIL_CONFLICT
     - ``bil_status_i.conflict_event``
   * - 8
     - BIL_MISMATCH
     - ``bil_status_i.mismatch_event``
   * - 9
     - BIL_LOCK
     - ``bil_status_i.lock_event``
   * - 10
     - BIL_UNLOCK
     - ``bil_status_i.unlock_event``
   * - 11
     - ACO_OVERLOAD
     - ``aco_status_i.overload_event``

CLEAR
~~~~~

Writing a one to a bit sends a one-cycle clear command to the unit that holds the state. The clear acts in
the unit, and the sticky bits in STATUS, FAULT and COMPLIANCE follow from the unit outputs.

.. list-table::
   :header-rows: 1

   * - Bit
     - Command
     - Clears
   * - 0
     - ``clear_image_error``
     - Latched tree image error
   * - 1
     - ``clear_lockout``
     - Checker lockout
   * - 2
     - ``clear_overflow``
     - FFT overflow flag
   * - 3
     - ``clear_faults``
     - Electrode faults
   * - 4
     - ``clear_compliance``
     - Compliance flags
   * - 5
     - ``clear_telemetry``
     - Telemetry failure
   * - 6
     - none, acts in wci_ctl
     - ACO_STATUS clip count, OVERFLOW and OVERLOAD

Commands from CTRL and CLEAR are high on ``command_o`` for exactly the one cycle after the edge that ends
the write. Several bits written together give their commands in the same cycle.

Counters
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Counts
   * - DROP_COUNT
     - 15:0
     - ``link_status_i.drop_event`` pulses, saturating at 0xFFFF
   * - FRAME_COUNT
     - 31:0
     - ``tick.frame_start`` cycles, wrapping
   * - TELEMETRY
     - 15:0
     - ``link_status_i.telemetry_event`` pulses, wrapping
   * - TELEMETRY
     - 16
     - ``link_status_i.telemetry_failure``
   * - BIL_DISCARD
     - 15:0
     - ``bil_status_i.discard_event`` pulses, saturating at 0xFFFF

A counter is incremented at the edge that ends the cycle of its event, so a read decoded in the cycle after
the event already shows it. The counters are cleared only by reset.

Bilateral synchronization
~~~~~~~~~~~~~~~~~~~~~~~~~

BIL_PHASE holds ``bil_status_i.phase_error`` and BIL_FREQ holds ``bil_status_i.freq``. Both are 18-bit
two's complement values, sign-extended to 32 bits. BIL_PEER holds the peer record
``bil_status_i.peer``:

.. list-table::
   :header-rows: 1

   * - Bits
     - Name
     - Content
   * - 7:0
     - SLOT
     - Slot count of the message
   * - 13:8
     - HOP
     - Hop of the sender in samples, the message field plus one
   * - 16
     - FOLLOWER
     - Role of the sender, 0 leader, 1 follower
   * - 24
     - ASLEEP
     - Status bit asleep of the message
   * - 25
     - STIMULATING
     - Status bit stimulating of the message
   * - 26
     - LOCKOUT
     - Status bit lockout of the message
   * - 27
     - LOCKED
     - Status bit locked of the message
   * - 31
     - VALID
     - A valid message was received since reset or since the last commit that changed the role

Acoustic output
~~~~~~~~~~~~~~~

ACO_STATUS reads zero in the small build, which has no wci_aco.

.. list-table::
   :header-rows: 1

   * - Bits
     - Name
     - Content
   * - 15:0
     - CLIP_COUNT
     - ``aco_status_i.clip_event`` pulses, saturating at 0xFFFF
   * - 16
     - OVERFLOW
     - Sticky, set by ``aco_status_i.overflow_event`` (a crossover section saturated)
   * - 17
     - OVERLOAD
     - Sticky, set by ``aco_status_i.overload_event`` (a modulator integrator reached its bound)
   * - 18
     - OUTPUT_ON
     - ``aco_status_i.output_on``, the level of ``rcv_en_o``
   * - 19
     - SETTLED
     - ``aco_status_i.settled``

CLIP_COUNT, OVERFLOW and OVERLOAD are kept in wci_ctl, because wci_aco sends only one-cycle event
pulses. A CLEAR write with bit 6 set clears all three at the edge that ends the write. An event in that
same cycle is kept, so the count is 1 or the bit set after the clear.

Register blocks
---------------

Every unit has a register block of up to eight words at 0x0100 + 0x20 b + 4 k, with the block number b of
the table. Addresses past the word count of a block are unmapped. The fields and reset values of each
block are given in the unit's section, and the CTL block below.

.. list-table::
   :header-rows: 1

   * - b
     - Block
     - Base
     - Words
   * - 0
     - CTL
     - 0x0100
     - 1
   * - 1
     - PDM
     - 0x0120
     - 2
   * - 2
     - FE
     - 0x0140
     - 3
   * - 3
     - FFT
     - 0x0160
     - 1
   * - 4
     - ENV
     - 0x0180
     - 2
   * - 5
     - FEAT
     - 0x01A0
     - 1
   * - 6
     - TREE
     - 0x01C0
     - 1
   * - 7
     - ARB
     - 0x01E0
     - 3
   * - 8
     - SEL
     - 0x0200
     - 2
   * - 9
     - MAP
     - 0x0220
     - 3
   * - 10
     - STIM
     - 0x0240
     - 6
   * - 11
     - LINK
     - 0x0260
     - 3
   * - 12
     - BIL
     - 0x0280
     - 4
   * - 13
     - ACO
     - 0x02A0
     - 2
   * - 14
     - ACO_SECTION1
     - 0x02C0
     - 5
   * - 15
     - ACO_SECTION2
     - 0x02E0
     - 5

Each word has a shadow copy and a committed copy, both reset to the block's reset value. The host writes
and reads the shadow copy. The unit sees only the committed copy, which changes only in a ``tick.commit``
cycle. All 32 bits of a shadow word are stored and read back, including reserved bits, which must be
written as zero. The committed copy equals the shadow copy at the commit, except for the CTL hop field.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Name
     - Reset
     - Meaning
   * - 0
     - 5:0
     - HOP
     - 8
     - Frame hop in samples, clamped to [4, 32] at the commit
   * - 0
     - 15:6
     - reserved
     - 0
     -
   * - 0
     - 31:16
     - SLEEP_SAMPLES
     - 1592
     - Quiet samples before the path sleeps, 0 disables sleep on silence

The clamp applies to the committed copy only. A HOP below 4 is committed as 4, a HOP above 32 as 32, and
the shadow copy keeps the written value.

Commit
------

Writing CTRL.COMMIT = 1 sets the commit-pending flag at the edge that ends the write. The commit is applied
at the next frame boundary, asleep or awake. At the edge that starts the boundary cycle every committed
word is loaded from its shadow word, the flag is cleared, and ``tick.commit`` is high in that boundary
cycle. Units therefore see the new committed values from the ``tick.commit`` cycle on, together with
``tick.boundary`` and ``tick.frame_start``. The commit is a single event for all blocks. Further commit
requests while the flag is set have no additional effect. Tables that are double-buffered in their units
copy their pending contents on the same ``tick.commit``.

Tables
------

Address bits 15:12 select the table region. The access goes over the configuration bus to the unit that
owns the region. The table layouts are given in the units' sections.

.. list-table::
   :header-rows: 1

   * - Bits 15:12
     - Unit
     - Word address on the bus
   * - 0x1
     - wci_env
     - ``paddr[11:2]``
   * - 0x2
     - wci_sel
     - ``paddr[11:2]``
   * - 0x3
     - wci_map
     - ``paddr[11:2]``
   * - 0x4
     - wci_stim
     - ``paddr[11:2]``
   * - 0x5
     - wci_link
     - ``paddr[11:2]``
   * - 0x6
     - wci_aco (large build; in the small build every access that reaches the bus ends with
       ``pslverr_o`` after one wait state)
     - ``paddr[11:2]``
   * - 0x8 to 0xB
     - wci_tree
     - ``paddr[13:2]`` = {tree[2:0], image, node[7:0]}

The word address is the word index within the region, zero-extended to the 12 bits of the bus. The tree
region spans four 4 KB regions, so its word address also contains address bits 13:12.

From the cycle after the decode cycle, ``cfg_req_o`` of the owning unit carries the request (valid, write,
address, write data) and holds it unchanged until the unit answers with ``cfg_rsp_i.ack`` for one cycle.
The request is withdrawn in the cycle after the ack, and the transfer completes with ``pready_o`` high in
that same cycle. ``pslverr_o`` is the unit's ``error``, and a read without error returns the unit's
``rdata``. An ack in the k-th cycle of the request gives k wait states. At most one request is pending at
a time, and the unit's clock is enabled while it is valid. A table write with a partial strobe, or an
access to a region that the table does not list, never reaches the bus and so has no wait state.

Interrupts
----------

A status bit is set by its event pulse whether or not it is enabled. A one written to a bit of IRQ_STATUS
clears it at the edge that ends the write, unless its event is high in that same cycle. ``irq_o`` is
registered and low in reset.

Clock enables
-------------

``clk_enable_o[u]`` is high in every cycle in which ``unit_busy_i[u]`` or the valid of ``cfg_req_o[u]``
is high. It is combinational, because the clock gate latches it while the clock is low. wci_bil has no
table, so its clock follows its ``busy_o`` alone. wci_aco's gate is opened by its ``busy_o`` and by its
table requests, asleep or awake, because the acoustic output runs while the analysis path sleeps. The gates of the shadow and committed words are open
while the synchronized reset is asserted, so that a simulation that starts with the reset already
asserted, without a reset edge, still resets these flops.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Requests in one cycle
     - Outcome
   * - Shadow write whose final edge is the commit edge
     - The committed word takes the old shadow value, the written value stays in the shadow for the next
       commit
   * - CTRL.COMMIT write whose final edge is the commit edge
     - The pending commit, if any, is applied and the new request stays pending for the next boundary
   * - Write of a one to IRQ_STATUS bit i and event i
     - Bit i stays set
   * - Event and a read of IRQ_STATUS or a counter in the decode cycle
     - The read returns the value before the event
   * - Drop event with DROP_COUNT at 0xFFFF
     - DROP_COUNT stays at 0xFFFF
   * - Discard event with BIL_DISCARD at 0xFFFF
     - BIL_DISCARD stays at 0xFFFF
   * - Clip event with the ACO_STATUS clip count at 0xFFFF
     - The count stays at 0xFFFF
   * - CLEAR bit 6 write and an acoustic clip, overflow or overload event
     - The count is 1 or the bit is set after the clear
