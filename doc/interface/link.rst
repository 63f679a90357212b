Forward link and telemetry (wci_link)
=====================================

wci_link decides at every slot whether a frame is sent, serializes the forward
frame with its CRC, pulls the pulse records from wci_stim while the frame is
on the wire, and runs the impedance telemetry. It keeps the sticky electrode
faults and compliance flags and reports the faults to wci_map and wci_stim.

Registers
---------

The block is register block 11, at APB address 0x0260 + 4 x word. The unit
sees the committed copy, which changes only at a commit.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Name
     - Reset
     - Meaning
   * - 0
     - 7:0
     - keepalive_interval
     - 8
     - A keepalive frame is sent in every keepalive_interval-th slot without
       an analysis frame. 0 sends none.
   * - 0
     - 10:8
     - retry_limit
     - 2
     - Re-requests of one telemetry request before it fails.
   * - 0
     - 12
     - telemetry_enable
     - 0
     - Measure the electrodes in round robin.
   * - 1
     - 15:0
     - open_threshold
     - 20,000
     - An impedance above this value faults the electrode.
   * - 1
     - 31:16
     - short_threshold
     - 200
     - An impedance below this value faults the electrode.
   * - 2
     - 15:0
     - timeout_ticks
     - 500
     - Time allowed for the answer, in ticks from the end of the frame that
       carried the request.
   * - 0
     - 11, 31:13
     - reserved
     - 0
     - Ignored.
   * - 2
     - 31:16
     - reserved
     - 0
     - Ignored.

Slot decision
-------------

In every cycle with ``tick_i.slot`` the unit decides once:

.. list-table::
   :header-rows: 1

   * - Condition at the slot
     - Action
   * - ``slot_frame`` = 1, ``frame_i.ready`` = 1 and ``frame_i.frame_id`` =
       ``tick_i.frame_id``
     - Take: ``link_req_o.take``, a stimulation frame (type 1) is sent
   * - ``slot_frame`` = 1 otherwise
     - Drop: ``link_req_o.drop`` and ``status_o.drop_event``, nothing is sent
   * - ``slot_frame`` = 0 and the keepalive count reaches the interval
     - A keepalive frame (type 0, no records) is sent
   * - ``slot_frame`` = 0 otherwise
     - Nothing is sent

The keepalive count is cleared by reset and at every slot with
``slot_frame``. At a slot without ``slot_frame`` and with keepalive_interval
k > 0 it is incremented, and when it reaches k or more (after k was lowered
by a commit) a keepalive frame is sent and the count returns to zero. With
k = 0 it stays at zero.

``link_req_o``, ``status_o.drop_event`` and ``status_o.frame_event`` are
registered and high for the one cycle after the slot cycle.
``status_o.frame_event`` marks every frame that is sent.

Every sent frame carries the sequence number and then increments it modulo
256. The sequence number is zero after reset, and the first frame sent after
reset has restart = 1, every later one restart = 0. ``status_o.seq`` is the
sequence number of the next frame. The hop field is ``tick_i.hop`` - 1 at the
slot.

Bit timing
----------

``link_data_o`` and ``link_active_o`` are registered. The first sync bit is
loaded at the edge that ends the slot cycle, and every later bit at the edge
that ends a ``tick_i.link_bit`` cycle, so bit k of a frame is on the output
from cycle s + 1 + 32k to cycle s + 32k + 32, where s is the slot cycle. After
the last CRC bit both outputs return to 0 at the next such edge. The frame
layout and the CRC are given in the forward link section. A frame of N records
takes 48 + 40N ticks and always ends before the next slot.

The unit counts link ticks and slots, never cycles, and it makes no use of the
slot interval, so the corrections of the timebase (Timebase, section
Corrections) change none of its rules. The bit grid is one bit per link tick,
so in a sample with a fine correction one bit lasts 31 or 33 cycles instead of
32, and the later bits of the frame move by one cycle. A coarse step only adds samples between two slots, which leaves a frame
more time before the next slot. The telemetry time-out is counted in link
ticks as well, so a corrected tick counts as one tick.

Records
-------

During a stimulation frame the unit pulls records from wci_stim one ahead of
the serializer. ``pulse_ready_o`` is high from the cycle after the take until
the record with last = 1 has been taken, whenever the one-record buffer is
empty. A record is handled when it is taken:

* present = 1 and bit ``electrode`` of ``electrode_fault_o`` is 0: it is
  stored in the buffer and serialized next,
* present = 1 and the electrode is faulted: it is skipped, and the next
  record is pulled,
* present = 0 and last = 0: it is discarded,
* last = 1: the records end after the buffered ones. A last record with
  present = 1 is handled as above before the end.

The buffer is emptied when its record starts on the wire, so a record is
checked against the faults at most one record time (40 ticks) before its
first bit. In the ``tick_i.link_bit`` cycle in which the next record's
presence bit would be loaded, the buffer holds a record, which is sent, or
the records have ended and the end bit is sent. If neither holds (an
underrun), the end bit is sent and the frame closes there. The remaining
records of the frame are then taken and discarded until last = 1. wci_stim
hands over every record well before it is needed (Pulse scheduling
(wci_stim), section Record timing), so an underrun does not occur in
operation.

Back-telemetry frame
--------------------

The implant answers a telemetry request with a frame of bits delivered on
``bt_bit_i`` (one bit per cycle with ``valid``), MSB first per field:

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Content
   * - Sync
     - 8
     - 0xE2
   * - Request id
     - 2
     - Id of the request being answered
   * - Reserved
     - 1
     - 0, not checked
   * - Electrode
     - 5
     - Electrode measured
   * - Impedance
     - 16
     - Impedance, unsigned, in the units of the thresholds
   * - Compliance
     - 32
     - Bit e set when electrode e reached its compliance limit
   * - CRC
     - 16
     - CRC-16-CCITT as in the forward frame, over the 56 bits from Request id
       through Compliance

The receiver keeps the last eight bits. When they equal the sync word it takes
the next 72 bits as one frame and then clears the eight bits, so the search
for the next sync starts afresh. The receiver runs whether or not a request
is waiting.

Telemetry requests
------------------

One request is handled at a time. A request has an electrode and counts its
attempts. ``command_i.telemetry_request`` stores a host request for
``command_i.telemetry_electrode`` (a later command replaces the electrode of
one that is still waiting). When no request is active, the host request
starts if there is one, otherwise, with telemetry_enable set, a round-robin
request for electrode r starts. r is 0 after reset and moves to
(r + 1) mod E when a round-robin request finishes, successful or not.

A request starts in a cycle in which no request is active, and it is pending
from the next cycle on. A frame carries the request when the request is
pending in the slot cycle in which the frame is decided. The frame sends it in
the telemetry request field as {1, id, electrode}, and the id counter (2 bits,
zero after reset) is incremented after it. Every other frame carries 0 in that
field.

The wait for the answer starts in the ``tick_i.link_bit`` cycle that ends that
frame (the cycle at whose edge ``link_active_o`` returns to 0). The later
``tick_i.link_bit`` cycles are counted cycles 1, 2 and so on. A back-telemetry
frame completes in the cycle in which its last CRC bit arrives, and the answer
is the first one that completes while waiting. The answer is judged in the
cycle after it completes. It is accepted when its CRC is right and its id and
electrode equal those of the request, and otherwise the attempt fails. The
attempt times out in the first counted cycle n with n >= timeout_ticks (the
first counted cycle when timeout_ticks is 0) if no answer has completed while
waiting, up to and including that cycle. An answer that completes in that
counted cycle is still judged, in the next cycle, and the attempt does not
time out.

timeout_ticks is compared with the value the unit sees in each counted cycle.
A commit falls on a ``tick_i.link_bit`` cycle, so the commit cycle is a
counted cycle of an attempt that is waiting. A commit that lowers
timeout_ticks to the count reached in the commit cycle, or below it, makes the
attempt time out in the commit cycle.

An attempt ends in the cycle in which its answer is judged or in which it
times out. After a failed attempt the request is pending again from the next
cycle, with a new id, if it has been re-requested fewer than retry_limit
times. Otherwise it finishes as a telemetry failure.
``status_o.telemetry_failure`` is set, and ``status_o.telemetry_event`` is high
in the next cycle. An accepted
answer finishes the request in the cycle in which it is judged. A new request
can start in the cycle after a request finishes.

An attempt that ends in a slot cycle therefore has no effect on the frame
decided in that cycle. The frame carries 0 in the request field, and a
re-request or a new request goes in the next frame that is sent. For example,
at hop 4 a frame of 48 bits ends 48 ticks after its slot, so with
timeout_ticks = 452 an attempt without an answer times out in the next slot
cycle, and its re-request waits for the frame of the slot after that.

When an answer is accepted, with impedance Z for electrode e below the
electrode count:

* Z is stored in the impedance table,
* Z > open_threshold or Z < short_threshold sets fault bit e and gives one
  cycle of ``status_o.fault_event``,
* compliance bits 0 to E-1 of the answer are ORed into the compliance flags,
  and ``status_o.compliance_event`` is high for one cycle when any of them is
  set.

These take effect at the edge that ends the cycle in which the answer is
judged, and the events are high in the next cycle.

The fault bits, the compliance flags and the telemetry failure are sticky.
``command_i.clear_faults``, ``clear_compliance`` and ``clear_telemetry`` clear
them, except that a bit set in the same cycle stays set. ``electrode_fault_o``
and ``status_o.fault`` are the fault bits, ``status_o.compliance`` the
compliance flags.

Impedance table
---------------

The table is region 0x5 (APB address 0x5000 + 4 x e), read only. Word e, for
electrode e below the electrode count, holds the last accepted impedance in
bits 15:0 and, in bit 16, a 1 once electrode e has been measured since reset.
Both reset to zero. A write, or a read of any other word, answers with an
error and no effect. The access is answered with ``cfg_rsp_o.ack`` in the
cycle after the request appears.

Clocking
--------

``busy_o`` is high at every slot, in every ``tick_i.link_bit`` cycle while a
frame is sent or an answer is awaited, with every back-telemetry bit, while a
record is taken, in the cycle of a registered pulse output, at a command, when
a request can start, and during a table access.
