Guava-NTB interface specification
=================================

Guava-NTB is a PCIe Gen4 x4 non-transparent bridge that sits between two endpoint controllers. Side E faces the enclave and side H faces the host. Traffic from E to H is called outbound and traffic from H to E inbound. The bridge forwards memory reads and writes through translated windows, answers BAR0 register accesses itself, and seals the traffic of sealed windows with AES-256-GCM.

This document specifies what you see at the ports and registers. Every number that a testbench needs is given here once. Where two requests can meet on one address or resource, the outcome is stated, or the order is stated to be free.

Clock and reset
---------------

The bridge has one clock (``clk``, 533 MHz target) and one asynchronous active-low reset (``rst_n``), which is released through a two-stage synchronizer. There is exactly one reset domain, so no part of the bridge can be reset alone.

While ``rst_n`` is low, and for up to 96 cycles after it rises (while the hold buffers are scrubbed), every ready output is low, every valid output is low, no credit is released and the key port is not ready. A transfer that you offer in the first cycle after reset is held by the valid/ready handshake and is taken when ready rises. Reset returns every register to its reset value, clears every queue and discards every TLP in flight. Macro contents are not cleared, but no field whose unknown value could forward or release traffic is kept in a macro.

Ports
-----

Each side has the same port groups. The prefix ``ectl`` names the enclave controller, ``hctl`` the host controller, ``brg`` the bridge and ``kmgr`` the key manager. Signals are named source, destination, meaning. The table lists side E; side H has the same ports with ``hctl`` in place of ``ectl``. Struct types are defined in the package ``gva_pkg``.

.. list-table:: Ports of one side (side E shown)
   :header-rows: 1
   :widths: 30 8 20 42

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``ectl_brg_rx_valid``
     - in
     - logic
     - RX beat valid
   * - ``ectl_brg_rx_beat``
     - in
     - ``gva_beat_t``
     - data [127:0], sop, eop; ``nullify`` is ignored on RX
   * - ``ectl_brg_rx_bar``
     - in
     - [2:0]
     - BAR number hit by the TLP, valid with sop
   * - ``brg_ectl_rx_ready``
     - out
     - logic
     - bridge takes the beat
   * - ``brg_ectl_rx_credit``
     - out
     - ``gva_rx_credit_t``
     - credit release pulses for PH, PD, NPH and NPD, each with a count
   * - ``brg_ectl_tx_valid``
     - out
     - logic
     - TX beat valid
   * - ``brg_ectl_tx_beat``
     - out
     - ``gva_beat_t``
     - data, sop, eop, nullify (valid with eop)
   * - ``ectl_brg_tx_ready``
     - in
     - logic
     - controller takes the beat
   * - ``ectl_brg_tx_credit``
     - in
     - ``gva_tx_credit_t``
     - per type (PH, PD, NPH, NPD, CPLH, CPLD) the link partner's cumulative credit limit, the controller's own cumulative consumption and an infinite flag
   * - ``brg_ectl_irq_valid``
     - out
     - logic
     - interrupt vector request
   * - ``brg_ectl_irq_vector``
     - out
     - [4:0]
     - vector number
   * - ``ectl_brg_irq_ready``
     - in
     - logic
     - controller takes the request
   * - ``ectl_brg_status``
     - in
     - ``gva_link_status_t``
     - link up, bus master enable, bus/device/function number, max payload size, max read request size

The key port is shared by both sides.

.. list-table:: Key port
   :header-rows: 1
   :widths: 30 8 20 42

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``kmgr_brg_key_valid``
     - in
     - logic
     - key write valid
   * - ``brg_kmgr_key_ready``
     - out
     - logic
     - bridge takes the write
   * - ``kmgr_brg_key_context``
     - in
     - [3:0]
     - context number
   * - ``kmgr_brg_key_slot``
     - in
     - logic
     - key slot
   * - ``kmgr_brg_key_zeroize``
     - in
     - logic
     - zeroize the context instead of writing a key
   * - ``kmgr_brg_key_data``
     - in
     - [255:0]
     - AES-256 key

Streams
-------

All four streams use the same format. A beat moves when valid and ready are both high. Valid may drop between beats of a TLP, and a source that raises valid holds it and the beat stable until ready.

Beat 0 carries the header. DW0 is in bits 31:0, DW1 in 63:32, DW2 in 95:64 and DW3 in 127:96, and each DW is a 32-bit value with the PCIe bit numbering of the PCIe Base Specification (DW0 bit 31 is the top bit of Fmt). A 3DW header leaves DW3 unused, and the bridge drives it to zero on TX. Payload starts in beat 1 and is address aligned: the byte at address ``a`` is in bits ``8*(a mod 16)`` upward, so the first payload DW sits in lane ``address[3:2]`` (``lower_address[3:2]`` for completions). The controller strips ECRC and delivers only TLPs that passed its link layer.

The bridge sets ``nullify`` on the eop beat of a TLP that it has started to send and must cancel. The controller then discards the TLP, and the testbench treats it as never sent.

Credits
-------

On TX the bridge keeps, per type, the cumulative credits that it has consumed. The controller reports on ``ectl_brg_tx_credit`` the credits that it consumes for TLPs of its own (MSI-X writes, configuration completions), and the bridge adds them to its own count. The controller must raise ``own_consumed`` no later than the cycle in which it commits its own TLP, and the bridge uses the new value from the next cycle on. The bridge registers the limits and uses a new limit from the next cycle on. A TLP that needs ``n`` credits of a type may be sent only when the type is infinite or ``(limit - (consumed + own_consumed + n)) mod 2^w <= 2^(w-1)``, where ``w`` is 8 for headers and 12 for data. Header credits count TLPs and data credits count 4-DW units, rounded up. While a side's link is down, the bridge holds its consumed counts of that side at zero, so the controller must start its limits and ``own_consumed`` counts afresh from the flow-control initialization that follows link up.

On RX the bridge releases credits with one-cycle pulses on ``brg_ectl_rx_credit``. PH and PD are released when the posted TLP's eop beat has been taken, with PD equal to the length field in 4-DW units. NPH (and NPD for an NP request that carries data) is released when the request leaves the NP ingress queue. For a request that the bridge answers itself, a UR or a register read, NPH is released when its completion leaves toward TX, and NPD when the bridge has taken the request. Completion credits are infinite, because completion space is reserved when a read is forwarded. The NP ingress queue holds 16 requests, and you must not advertise more than 16 NPH credits on a side. A completion that the bridge makes waits for the posted writes of the other side that entered before it (see Ordering), in a queue of 16 completions of its kind, and holds its NPH credit meanwhile. Posted TLPs are therefore never held behind an NP request or behind such a completion, as long as the controller keeps within that rule.

Windows
-------

.. list-table:: BAR numbers
   :header-rows: 1

   * - BAR
     - Window
   * - 0 (32-bit)
     - registers
   * - 1 (32-bit)
     - direct window 0
   * - 2 (BAR2/3, 64-bit)
     - direct window 1
   * - 4 (BAR4/5, 64-bit)
     - LUT window: the lower half holds 64 segments, the upper half is the metadata aperture
   * - 3, 5, 6, 7
     - unsupported

Every window size is a power of two, ``2^size_log2`` bytes, set by the enclave to match the controller's BAR. The offset of a request is its address masked to the window size.

A direct window translates by bit replacement: the translated address is ``(base & ~(size-1)) | offset``.

The LUT window of ``2^n`` bytes (``n`` at least 19) has 64 segments of ``2^(n-7)`` bytes in its lower half. The segment index is ``offset[n-2:n-7]``. Each segment has a valid bit, a sealed bit, a read enable, a write enable, a context number and a translated base. The translated address of a plain segment is ``(base & ~(segment_size-1)) | (offset & (segment_size-1))``. Because a segment is at least 4 KiB, a legal TLP never crosses one.

The upper half of the LUT window on side H is the metadata aperture of sealed records. On side E the upper half is unsupported.

When the requester-ID check of a side is enabled, a request through windows 1, 2 or 4 is admitted only when its requester ID matches a valid entry of that side's 32-entry table that has the read enable (for reads) or write enable (for writes) set. BAR0 accesses are not checked.

Request handling
----------------

Every TLP that arrives on RX gets exactly one verdict. The checks are made in the order of the table, and the first one that applies decides. A posted TLP that is not forwarded is dropped. An NP request that is not forwarded gets one completion with status UR from the bridge, and no other TLP. The verdict's event is counted in the counters of the side where the TLP entered, and a dropped or refused TLP is logged in that side's first-error log.

.. list-table:: Verdicts, in order of precedence
   :header-rows: 1
   :widths: 6 44 25 25

   * - #
     - Case
     - Posted
     - Non-posted
   * - 1
     - Malformed (rules below)
     - drop, ``MALFORMED``
     - UR, ``MALFORMED``
   * - 2
     - Fmt/Type that the bridge does not forward: messages, MRdLk, IO, configuration, AtomicOps
     - drop, ``UNSUPPORTED_POSTED``
     - UR, ``UR_SENT``
   * - 3
     - Completion (Cpl, CplD)
     - to the read path of the other direction
     - 
   * - 4
     - BAR0 with length 1 or 2 DW
     - register write
     - register read
   * - 5
     - BAR0 with any other length
     - drop, ``REGISTER_UNSUPPORTED``
     - UR, ``UR_SENT``
   * - 6
     - BAR 3, 5, 6 or 7, a disabled window, the upper half of the LUT window on side E, or a read of the metadata aperture
     - drop, ``UNSUPPORTED_POSTED``
     - UR, ``UR_SENT``
   * - 7
     - requester ID not admitted
     - drop, ``REQUESTER_DENIED``
     - UR, ``REQUESTER_DENIED``
   * - 8
     - LUT segment not valid, or its read or write enable not set
     - drop, ``UNSUPPORTED_POSTED``
     - UR, ``UR_SENT``
   * - 9
     - bus master enable of the other side's controller is clear
     - drop, ``UNSUPPORTED_POSTED``
     - UR, ``UR_SENT``
   * - 10
     - sealed segment, or the metadata aperture (side H writes)
     - sealed path
     - sealed read on side E (see Sealed reads), UR on side H
   * - 11
     - anything else
     - forwarded
     - forwarded

Completions (CplLk and CplDLk) that can match no read are dropped and counted as ``UNEXPECTED_CPL``.

A TLP is malformed when any of these holds:

- Fmt/Type is a reserved encoding.
- A request or completion with data has a payload whose DW count differs from its length field.
- A write or completion carries more than the side's max payload size.
- A read asks for more than the side's max read request size.
- A request crosses a 4 KiB boundary.
- Byte enables break the PCIe rules: length 1 with a nonzero last BE, or length above 1 with a zero first or last BE.

A posted TLP whose payload turns out to be shorter or longer than its length field may already be leaving on TX. The bridge then ends it with ``nullify``, so it is dropped all the same.

Forwarding
----------

A forwarded request leaves on TX of the other side with the translated address, the other side's bus/device/function number as requester ID, and its own TC, attributes, EP bit, length and byte enables. The bridge uses a 3DW header when the translated address is below 4 GiB, and a 4DW header otherwise. A forwarded write has tag 0. A poisoned write to a plain window is forwarded with EP set.

The bridge splits a posted write that exceeds the egress side's max payload size. Pieces end on boundaries that are multiples of the max payload size. Each piece carries 0xF as first and last byte enable, except that the first piece keeps the original first BE and the last piece the original last BE. A one-DW piece has last BE 0 and, when it is both the first and the last DW, first BE equal to the original first BE AND the original last BE. When a write must be split, the bridge waits for its whole payload before it sends the first piece.

Plain 256-byte writes pass in cut-through mode. Back-to-back 256-byte writes leave without an idle beat between them, and the first beat of a write leaves within 12 cycles of its first beat on RX, when the egress side has credits and ready.

Reads
-----

A forwarded read is split into sub-requests that end on 256-byte boundaries and are no larger than the egress side's max read request size. Each sub-request carries a bridge tag: bits 4:0 are the tag index (32 per direction) and bits 7:5 a generation. The bridge keeps the original requester ID, tag, TC, attributes, address and length, and sends completions to the requester with its own bus/device/function number as completer ID.

Completions to the requester are at most the requester side's max payload size, end on 64-byte boundaries (the read completion boundary), and carry the recomputed byte count and lower address. Completions of one request leave in address order. Completions of different requests are not ordered against each other, and a request whose data has arrived never waits for another request's data, except behind the first completion of a sealed record whose tag check has not yet ended (see Sealed reads).

A free tag goes first to the sealed reads in progress, in the order that Sealed reads gives, and then to the plain read being split, which left the NP ingress queue after them.

A completion from the completer is matched by tag index, generation and requester ID, and its byte count and lower address must continue the sub-request. A completion that matches nothing (no tag in use, wrong generation or requester ID, or more data than the sub-request asked for) is dropped, counted as ``UNEXPECTED_CPL`` and logged. A poisoned completion of a plain read is forwarded poisoned. A completion with status UR or CA ends the original request with one completion of that status, and the remaining sub-requests stay tracked until they complete or time out.

The completion timeout is set in microseconds, from 50 us to 50 ms, on the time base (``TIME_BASE`` clock cycles per microsecond). A read whose sub-request times out ends with one Completer Abort, and the timeout is counted. The timer counts whole microseconds and visits the tags of a direction in turn, one tag per clock cycle, so a sub-request can time out up to 2 us plus 32 clock cycles after the set value. A matching completion whose header the bridge takes before its sub-request times out is accepted and forwarded, because the sub-request cannot time out until the completion's data has been written. If the sub-request is still incomplete then, it times out at the first visit of its tag after the data is written. A completion whose header is taken in the clock cycle of the timeout or later is dropped and counted as ``UNEXPECTED_CPL``. The Completer Abort leaves the bridge more than the set value after the sub-request left it. It leaves at most the set value plus 2 us plus 48 clock cycles after, plus 32 clock cycles for every visit of the tag after the set value that finds a completion with the tag's index being checked or written, unless the requester side holds the completion back. An index's generation advances only when a read on it times out, so that a late completion for a timed-out tag never matches a later read on the same index, and an index whose generation would wrap rests until a full timeout period has passed.

Every forwarded read gets exactly one final completion, through timeout and link down: either its last successful completion, or one completion with status UR or CA. The only exception is a read whose requester's own link is down, which gets nothing.

Ordering
--------

The bridge follows the PCIe ordering rules for each flow (E RX toward H TX, and H RX toward E TX):

- Posted writes leave in arrival order.
- A read, a completion or an interrupt request never passes a posted write that entered before it, in the same direction. A completion or register-read completion made by the bridge counts as entering when it is made.
- Posted writes may pass reads and completions.
- Completions are never blocked behind reads.

An interrupt request on side S is ordered after every posted write toward S that entered before the event that raised it.

Register side effects that the other side can observe (doorbells, scratchpads, messages) are ordered the same way. A host read of ``DOORBELL_STATUS`` that enters after an enclave write which rang a doorbell returns the bit set, and its completion leaves after every posted write that the enclave sent before the doorbell.

The stamps that implement these rules are set as follows:

- An interrupt raised by a register write leaves after the write itself has retired.
- A register-read completion is ordered after every posted write toward the requester that entered before the read was executed.
- A read that reaches the tag allocator while its completer's link is down is answered once with a Completer Abort.
- An inbound data or metadata TLP that completes no record retires its posted number at once. When it completes records, their releases or drops share its number, and posted TLPs behind it wait for all of them.
- The pieces of a split posted write share one number, so a read behind the write waits for the last piece.

Link events
-----------

When the host link goes down, the bridge drops and counts (``LINK_DOWN_DROP``, on side E) every outbound posted write, flushes the H TX queues, and answers every outstanding outbound read with one Completer Abort. When the enclave link goes down, it drops and counts (on side H) every inbound posted write, flushes the E TX queues and answers every outstanding inbound read with one Completer Abort, and it zeroizes every sealed context and scrubs every hold buffer. A queue is flushed by discarding its TLPs, and a TLP that had started to leave ends with ``nullify``. When the link comes back up, forwarding resumes with the configuration unchanged.

Register map
------------

BAR0 is 16 KiB on each side. Registers are 32 bits wide and accessed with 1 or 2 DW reads and writes. Byte enables apply per byte. Reads of undefined offsets return zero, and writes to them are ignored. Register-read completions carry status SC.

Register accesses of one side are executed in the order they arrive. A register write takes effect a few cycles after the bridge has taken it, and a request that arrives right behind it may still be translated with the old setting. A register read completes only after every earlier register write of its side has taken effect. After you change a window, a segment or a requester entry, read any register of the same side back before you send a request that relies on the change.

Common registers
~~~~~~~~~~~~~~~~

These exist on both sides at the same offsets. "Other side" means the peer of the side that is accessed.

.. list-table:: Common registers
   :header-rows: 1
   :widths: 12 22 10 56

   * - Offset
     - Name
     - Access
     - Meaning
   * - 0x000
     - ``ID``
     - RO
     - 0x4756_4E42
   * - 0x004
     - ``CAPS``
     - RO
     - [7:0] contexts, [15:8] read tags per direction, [23:16] hold buffers, [24] side (0 for E, 1 for H)
   * - 0x010
     - ``DOORBELL_RING``
     - WO
     - each 1 sets that bit of the other side's ``DOORBELL_STATUS``
   * - 0x014
     - ``DOORBELL_STATUS``
     - RW1C
     - doorbells rung by the other side
   * - 0x018
     - ``DOORBELL_MASK``
     - RW
     - 1 masks a doorbell from the interrupt; reset 0xFFFF_FFFF
   * - 0x020 to 0x02C
     - ``MESSAGE_OUT[0..3]``
     - WO
     - writes the other side's ``MESSAGE_IN[i]`` and sets its ``MESSAGE_STATUS`` bit i
   * - 0x030 to 0x03C
     - ``MESSAGE_IN[0..3]``
     - RO
     - last message from the other side
   * - 0x040
     - ``MESSAGE_STATUS``
     - RW1C
     - [3:0] a message arrived in ``MESSAGE_IN[i]``
   * - 0x044
     - ``MESSAGE_MASK``
     - RW
     - [3:0] 1 masks the message interrupt; reset 0xF
   * - 0x050
     - ``LINK_STATUS``
     - RO
     - [0] the other side's link is up
   * - 0x054
     - ``LINK_EVENT``
     - RW1C
     - [0] the other side's link went down, [1] it came up
   * - 0x058
     - ``LINK_EVENT_MASK``
     - RW
     - [1:0] 1 masks the link interrupt; reset 0x3
   * - 0x060
     - ``VECTOR_DOORBELL``
     - RW
     - [4:0] vector of the doorbell interrupt; reset 0
   * - 0x064
     - ``VECTOR_MESSAGE``
     - RW
     - [4:0] vector of the message interrupt; reset 1
   * - 0x068
     - ``VECTOR_LINK``
     - RW
     - [4:0] vector of the link interrupt; reset 2
   * - 0x06C
     - ``VECTOR_ERROR``
     - RW
     - [4:0] vector of the error interrupt; reset 3
   * - 0x070
     - ``FIRST_ERROR``
     - RW1C
     - [31] a header is logged, [3:0] its event number; writing 1 to bit 31 clears the log and rearms it
   * - 0x074
     - ``ERROR_MASK``
     - RW
     - [0] 1 masks the error interrupt; reset 1
   * - 0x080 to 0x08C
     - ``FIRST_ERROR_HEADER[0..3]``
     - RO
     - DW0 to DW3 of the logged header
   * - 0x100 to 0x13C
     - ``SCRATCHPAD[0..15]``
     - RW
     - shared by both sides; reset 0
   * - 0x200 to 0x23C
     - ``COUNTER[0..15]``
     - RO, write clears
     - event counters of this side, indexed by event number; 32 bits, saturating

.. list-table:: Event numbers
   :header-rows: 1

   * - #
     - Event
     - #
     - Event
   * - 0
     - ``MALFORMED``
     - 8
     - ``CPL_TIMEOUT``
   * - 1
     - ``UNSUPPORTED_POSTED``
     - 9
     - ``CPL_ERROR`` (UR or CA from the completer)
   * - 2
     - ``UR_SENT``
     - 10
     - ``HOLD_TIMEOUT``
   * - 3
     - ``REQUESTER_DENIED``
     - 11
     - ``TAG_FAIL``
   * - 4
     - ``SEALED_DROP``
     - 12
     - ``REPLAY``
   * - 5
     - ``POISON_DROP``
     - 13
     - ``HOLD_FULL_DROP``
   * - 6
     - ``LINK_DOWN_DROP``
     - 14
     - ``ZEROIZE_DISCARD``
   * - 7
     - ``UNEXPECTED_CPL``
     - 15
     - ``REGISTER_UNSUPPORTED``

Every event is counted, also when every unit of a side reports every event in every cycle. A counter saturates at 0xFFFF_FFFF, and a write with any byte enable set clears it. A counter read may include events that arrive while the read is in progress, and it never returns less than an earlier read of the same counter unless the counter was cleared between the two. Side E's view of side H's counters at 0x300 follows the same rules.

Interrupts
~~~~~~~~~~

A side requests an interrupt vector when an unmasked status bit is set by an event (a doorbell rung, a message written, a link event, or a header logged in ``FIRST_ERROR``), and when a mask bit is cleared while its status bit is set. An event raised while an earlier request of its source still waits in the register block is merged into that request, which is then ordered after the newest event. An event raised after the request has been handed on toward TX produces one more request, so a source can have two requests in flight. Each source has its own vector register.

Enclave-only controls
~~~~~~~~~~~~~~~~~~~~~

These registers exist only in side E's BAR0. Side H sees its own side's translation block (0x500 to 0x5FF, LUT and requester tables) read-only at the same offsets, reads zero elsewhere in these ranges, and its writes there are ignored. Side E also sees side H's counters read-only at 0x300 to 0x33C.

.. list-table:: Translation block of one side (side E at 0x400, side H at 0x500)
   :header-rows: 1
   :widths: 12 24 10 54

   * - Offset
     - Name
     - Access
     - Meaning
   * - +0x00
     - ``DIRECT0_CTRL``
     - RW
     - [0] enable, [13:8] size_log2 (12 to 63); reset 0
   * - +0x08, +0x0C
     - ``DIRECT0_BASE_LO``, ``_HI``
     - RW
     - translated base, bits 31:0 and 63:32
   * - +0x10
     - ``DIRECT1_CTRL``
     - RW
     - as ``DIRECT0_CTRL``
   * - +0x18, +0x1C
     - ``DIRECT1_BASE_LO``, ``_HI``
     - RW
     - as direct window 0
   * - +0x20
     - ``LUT_CTRL``
     - RW
     - [0] enable, [13:8] size_log2 of the whole BAR4/5 window (19 to 63); reset 0
   * - +0x24
     - ``REQUESTER_CTRL``
     - RW
     - [0] requester-ID check enable; reset 0
   * - +0x28, +0x2C
     - ``METADATA_BASE_LO``, ``_HI``
     - RW
     - host address of the metadata region (side E block only)
   * - +0x30
     - ``METADATA_CTRL``
     - RW
     - [13:8] size_log2 of the metadata region (side E block only)

.. list-table:: Tables (side E first, side H second)
   :header-rows: 1
   :widths: 22 22 56

   * - Offsets
     - Name
     - Meaning
   * - 0x1000, 0x1400 + 16 n
     - ``SEGMENT_CTRL[n]``
     - [0] valid, [1] sealed, [2] read enable, [3] write enable, [11:8] context; reset 0
   * - 0x1004, 0x1404 + 16 n
     - ``SEGMENT_BASE_LO[n]``
     - bits 31:12 of the base in [31:12]; [11:0] read zero
   * - 0x1008, 0x1408 + 16 n
     - ``SEGMENT_BASE_HI[n]``
     - bits 63:32 of the base
   * - 0x1800, 0x1880 + 4 n
     - ``REQUESTER[n]``
     - [15:0] requester ID, [16] valid, [17] read enable, [18] write enable; reset 0

A segment's base is written in two steps. A write of ``SEGMENT_BASE_LO[n]`` is held, and the next write of ``SEGMENT_BASE_HI[n]`` stores both halves at once. A lookup in between sees the old base. You should clear the segment's valid bit while you change its base.

.. list-table:: Global controls
   :header-rows: 1
   :widths: 12 22 10 56

   * - Offset
     - Name
     - Access
     - Meaning
   * - 0x600
     - ``TIME_BASE``
     - RW
     - [9:0] clock cycles per microsecond; reset 533
   * - 0x604
     - ``CPL_TIMEOUT``
     - RW
     - [15:0] completion timeout in microseconds, 50 to 50,000 (other values are taken as the nearest limit); reset 50,000

The controls of the sealed path are specified with it and occupy 0x640 to 0x7FF.

Simultaneous accesses
~~~~~~~~~~~~~~~~~~~~~

The register accesses of the two sides execute in any order that keeps each side's own arrival order. A write takes effect after its last beat has been taken and before any later read of its own side completes. An event is counted, and an error logged, before any register access that arrives on its side after the event's TLP has been taken. The bridge's execution cycle cannot be seen at the ports, so the table below states what happens when two accesses execute in the same cycle, and a testbench must accept either order wherever the two could have executed in different cycles.

.. list-table:: Outcomes when accesses execute together
   :header-rows: 1
   :widths: 50 50

   * - Accesses in the same cycle
     - Outcome
   * - both sides write one scratchpad
     - side E's write wins
   * - a doorbell is rung and the same status bit is cleared
     - the bit stays set, and an interrupt is requested if unmasked
   * - a message arrives and its status bit is cleared
     - the bit stays set
   * - a counter is cleared and its event occurs
     - the counter reads 1
   * - an error is logged and ``FIRST_ERROR`` is cleared
     - the clear applies first, and the log then holds the new error
   * - two errors of one side occur together
     - the one from the earlier stage (RX decode before completion matching) is logged
   * - a register read and a write to the same register
     - the order in which they arrived on RX decides; reads and writes from different sides are in the order the bridge took them, which is free

Sealed windows
--------------

A sealed window divides its segments into 256-byte records. Outbound, an enclave write to a sealed segment is encrypted as it streams and followed by a 32-byte metadata write. Inbound, a host record is held until its data and metadata are both in, verified and checked against a 64-record anti-replay window before it is released. An enclave read of a sealed segment fetches the records that it touches with their metadata, verifies them and returns plaintext or one Completer Abort. A host read of a sealed segment or of the metadata aperture gets UR.

Record format
~~~~~~~~~~~~~

A record is 256 bytes of plaintext at a record-aligned offset, sealed with AES-256-GCM under the context's key. The record index is the record's offset in the lower half of the LUT window divided by 256. It is 32 bits wide, so a LUT window that holds sealed segments must be at most 2^41 bytes. The IV is 96 bits: a 32-bit salt followed by the 64-bit counter, both big-endian. J0 is the IV followed by the 32-bit block counter 1, and data block ``i`` (0 to 15) is encrypted with block counter ``i + 2``. The AAD is one 16-byte block: the record index (8 bytes, little-endian), the context number (1 byte), three zero bytes and the key epoch (4 bytes, little-endian). The tag is the full 128-bit GCM tag. Python's ``AESGCM`` with ``nonce = IV`` and this AAD gives the same ciphertext and tag.

The 32-byte metadata record holds the counter (bytes 0 to 7, little-endian), the key epoch (bytes 8 to 11, little-endian), four zero bytes that the receiver ignores, and the tag (bytes 16 to 31, in GCM byte order). On side E the metadata of record ``i`` is written to ``(METADATA_BASE & ~(2^m - 1)) | ((32 i) & (2^m - 1))``, where ``m`` is the size_log2 of ``METADATA_CTRL``. On side H the host writes it into the metadata aperture at offset ``32 i``.

Each context has two salts, one for records that the bridge seals (send) and one for records that it opens (receive). The two must differ, and the peer that exchanges records with the enclave uses the same pair swapped. Without distinct salts, the bridge and its peer would both seal their record ``n`` under the same key and IV. A context whose two salts are equal is treated as having no key.

Keys, epochs and counters
~~~~~~~~~~~~~~~~~~~~~~~~~

Each of the 16 contexts has two key slots, an active-slot pointer (0 after reset), a 32-bit epoch (0 after reset) and a 64-bit counter (0 after reset). A context is enabled when its active slot holds a valid key. A slot becomes valid when a key written to it has been loaded, which includes computing its hash key H = E(K, 0) and H squared. Key material is never readable from any register.

Sealing a record uses the active slot, the current epoch and the counter, and then increments the counter. The counter runs across epochs and is kept through zeroize and link down. Only a bridge reset clears counters, epochs and anti-replay state. A record is sealed only while its counter is below the exhaustion limit (``SEAL_LIMIT``), so the counter value equal to the limit is never used and the counter never wraps.

A rollover is requested by writing 1 to ``CTX_CONTROL[0]``. It is taken only when the other slot holds a valid key, and is otherwise ignored. A pending rollover takes effect at the context's next record boundary: at once when no outbound record of the context is open, or else when the open record completes or is abandoned. It makes the other slot active, increments the epoch and starts the grace period of ``SEAL_GRACE`` microseconds. Grace ends no earlier than ``SEAL_GRACE`` microseconds and no later than ``SEAL_GRACE`` + 1 microseconds plus 17 cycles after the rollover takes effect, and a change of ``SEAL_GRACE`` applies from the next rollover. During grace an inbound record with the previous epoch is verified with the previous slot. After grace, such a record fails as a tag failure. The previous slot keeps its key and valid bit until a key write or zeroize changes it. An inbound record with any epoch other than the current one or, during grace, the previous one fails as a tag failure.

After a bridge reset you restore each context's counter with ``CTX_COUNTER_LO`` and ``CTX_COUNTER_HI``, and its anti-replay mark with ``CTX_REPLAY_MARK_LO`` and ``CTX_REPLAY_MARK_HI``. Each restore may raise the value but never lowers it, and a write that would lower it is ignored. The key manager must not load a key used before the reset unless both have been restored.

Key port
--------

A transfer takes place when ``kmgr_brg_key_valid`` and ``brg_kmgr_key_ready`` are both high. The bridge raises ready only while valid is high, because the cycle in which it is ready is taken from the AES engine to write the key store. You must therefore raise valid without waiting for ready and hold it with the other key-port inputs until the transfer. When no key load or zeroize is in progress, ready follows valid within 8 cycles. With ``kmgr_brg_key_zeroize`` low it writes ``kmgr_brg_key_data`` into slot ``kmgr_brg_key_slot`` of context ``kmgr_brg_key_context``. With zeroize high it zeroizes the context, and the slot and data are ignored. Key bytes are in GCM order: byte 0 of the AES-256 key is in bits 255:248.

A key write is refused when any of these holds:

.. list-table:: Refused key writes
   :header-rows: 1
   :widths: 10 90

   * - Reason
     - Case
   * - 1
     - the slot is the active slot of an enabled context
   * - 2
     - the slot is the previous slot of the context and its grace period is running
   * - 3
     - a record or sealed read that was verified, or is being verified, under the slot has not finished (the slot's hold count in ``CTX_HOLDS`` is not zero)

A refused write is taken and discarded. The bridge records it in ``KEY_REFUSAL`` and sets ``SEAL_EVENT[0]``, which raises the sealed-path interrupt when unmasked. Any other write clears the slot's valid bit at once, stores the key, and sets the valid bit again when H and H squared have been computed, at most 200 cycles after the transfer. Until then ready stays low, so the next transfer is taken at most 208 cycles after a key write.

A register read of side E that has arrived on RX but not yet completed when a transfer is taken may return the key state from before or after that transfer. A read that arrives after the transfer returns the state after it.

A zeroize clears both slots of the context and their H values, clears the valid bits, cancels a pending rollover and ends the grace period. The context's open outbound record is abandoned, and its sealed TLPs in the outbound stage are discarded (counted as ``ZEROIZE_DISCARD`` on side E), or nullified if they have started to leave. Its inbound records that are open, waiting for verify, in verify or accepted with their release not yet started are dropped and their buffers scrubbed (counted as ``ZEROIZE_DISCARD`` on side H), except that a record already in the anti-replay check finishes its window update first. A release that has started completes, or ends with ``nullify`` when part of its keystream was made after the slot was cleared. The zeroize finishes at most 16 cycles after the transfer, and ready stays low until then. When the enclave link goes down, every context is zeroized in the same way within 80 cycles, and ready stays low meanwhile. Counters, epochs, salts and anti-replay state are kept.

While reset is asserted, and until the post-reset scrub of the hold buffers has finished, the key port is not ready.

Outbound sealing
~~~~~~~~~~~~~~~~

Every posted TLP from side E passes the outbound stage in arrival order. Plain TLPs pass unchanged, so a plain TLP behind a sealed one waits for it. A posted write to a sealed segment (a sealed TLP) is checked in this order, and the first rule that applies decides:

.. list-table:: Outbound sealed TLPs, in order of precedence
   :header-rows: 1
   :widths: 6 54 40

   * - #
     - Case
     - Outcome
   * - 1
     - poisoned
     - dropped, ``POISON_DROP``; the context's open record is abandoned
   * - 2
     - the record offset is not a multiple of 64, the length is not a multiple of 64 bytes, the write runs past the end of its record, or a byte enable is not 0xF
     - dropped, ``SEALED_DROP``
   * - 3
     - the context is quarantined
     - dropped, ``SEALED_DROP``, ``SEAL_EVENT[3]``; the open record is abandoned
   * - 4
     - record offset 0 (a new record) while the context is not enabled or its salts are equal
     - dropped, ``SEALED_DROP``, ``SEAL_EVENT[1]``; the open record is abandoned
   * - 5
     - record offset 0 while the counter has reached ``SEAL_LIMIT``
     - dropped, ``SEALED_DROP``, ``SEAL_EVENT[2]``; the open record is abandoned
   * - 6
     - record offset 0
     - starts a new record; an open record of the context is abandoned
   * - 7
     - the TLP continues the context's open record (same record index, offset equal to the end of the previous TLP)
     - sealed as part of that record
   * - 8
     - anything else
     - dropped, ``SEALED_DROP``; the open record stays open

Every drop of a sealed TLP is also counted in the context's ``CTX_DROP_COUNT`` and logged in side E's first-error log. A record therefore arrives as one to four TLPs in ascending contiguous order from its first byte, and records of different contexts may interleave TLP by TLP. A new record takes the active slot, the epoch and the counter of its context, and increments the counter.

A sealed TLP leaves toward the host with its translated address, length, TC and attributes, and its payload replaced by the ciphertext. When a TLP completes its record, the bridge sends the metadata write right behind it: a 32-byte MWr to the metadata address of the record, with byte enables 0xF, the TC and attributes of the record's last TLP, and a 4DW header when the address is 4 GiB or above. An abandoned record gets no metadata write.

Zeroize can clear a slot while a TLP is being sealed with it. The bridge then sends zeros in place of every block that was encrypted after the slot was cleared, ends the TLP with ``nullify`` and abandons the record.

A sealed TLP that ends with ``nullify`` for another reason, such as a payload longer or shorter than its length field or a slot cleared by a key write, also abandons its record. The later TLPs of that record that are still in the outbound stage are discarded as by a zeroize, and later records of the context are sealed as usual.

A read or completion on side H never passes the metadata write of a record whose data TLP entered before it.

Inbound records
~~~~~~~~~~~~~~~

Every posted TLP from side H passes the inbound stage in arrival order. A posted write to a sealed segment is a data piece, and a posted write to the metadata aperture is a metadata piece. Data pieces must start on a 64-byte boundary of their record, be a multiple of 64 bytes and stay within the record. Metadata pieces must start on a 32-byte boundary, be a multiple of 32 bytes, stay within one 512-byte block of the aperture, and belong to a segment that is valid, sealed and write-enabled. A segment's metadata fills whole 512-byte blocks, so such a piece never covers records of two segments. The context of a metadata piece is that of its segment. Every byte enable must be 0xF. A piece that breaks these rules is dropped and counted as ``SEALED_DROP``. A poisoned piece is dropped and counted as ``POISON_DROP`` whether or not it also breaks these rules, and the open record that it belongs to (for a metadata piece, the record of its first 32 bytes) is abandoned. A piece for a quarantined context is dropped and counted as ``SEALED_DROP``. Each of these drops also counts in the context's ``CTX_DROP_COUNT``.

A record is held in one of 16 hold buffers of 256 bytes. A piece is matched by context and record index against the open buffers. A piece that matches no open buffer opens a new one. Data pieces may arrive in any order, and a repeated piece overwrites the earlier one. The metadata may come before, between or after the data pieces. A record is closed when all of its data and its metadata are in. A closed record takes no further writes, and a later piece for the same record opens a new buffer. A record closed by one 32-byte part of a metadata piece can be verified and released before the rest of that piece has been taken. When no buffer is free and at least one is closed or being scrubbed, the stage stops taking posted TLPs from H RX, which holds back posted credits. When every buffer holds an open record, a piece that would open a new one is dropped and counted as ``HOLD_FULL_DROP``. A metadata piece is handled 32 bytes at a time in record order, each part as a piece of its own record. When one part finds every buffer open, the parts before it are kept, and that part and the rest of the piece are dropped and counted once as ``HOLD_FULL_DROP``.

A closed record is verified with the slot of its epoch (see Keys, epochs and counters) and the receive salt. A tag failure, including a missing key or an unknown epoch, drops the record and counts ``TAG_FAIL`` on side H and in the context's ``CTX_TAG_FAIL_COUNT``. A record that passes is checked against the context's anti-replay window:

- When no record of the context has been accepted since reset, or the counter is above the high-water mark, the record is accepted and the counter becomes the new mark.
- When the counter is 1 to 63 below the mark, the record is accepted once. A second record with that counter is a replay.
- When the counter equals the mark, or is 64 or more below it, the record is a replay.

A mark restore (a write of ``CTX_REPLAY_MARK_HI``) sets the mark to the larger of the stored mark and the written value, and marks every counter at or below the written value as seen. The restore and the check of a record are applied one at a time, and the window that results from a restore and a check of the same context does not depend on their order. Only the outcome of the record can differ: when its counter is at or below the restored value, it is a replay if the restore was applied first, and it is judged against the earlier window otherwise. A restore that you write while a record of its context is between close and release can be applied on either side of that record's check, so a testbench must accept both outcomes for such a record. A restore written after the record has been released, dropped or counted as a replay is applied after its check.

After reset the stage clears the anti-replay windows of all contexts, one per cycle. No record is checked until the sweep has ended, and a restore written during the sweep is applied when it ends. The sweep ends before the hold buffers have been scrubbed, so you cannot see it at the ports. A read of ``CTX_REPLAY_MARK_LO``, ``_HI`` or ``CTX_REPLAY_STATUS`` after reset returns zero until a record of the context is accepted or its mark is restored.

A replay is dropped and counts ``REPLAY`` on side H and in ``CTX_REPLAY_COUNT``. An accepted record is decrypted and written to the translated enclave address of its first byte as one 256-byte posted write with TC 0, no attributes and byte enables 0xF, which is split at the enclave's max payload size like any other write. No byte of a record leaves before its tag check has passed. Every buffer is scrubbed to zero before it is reused, whatever the outcome.

Verify and the anti-replay check take at least 23 cycles from the cycle in which a record closes. The release of an accepted record starts when its keystream is requested, and it finishes when its last beat has entered the enclave's posted TX queue, which holds up to four TLPs while enclave posted credits are withheld. A record keeps its hold buffer and its slot hold until its release has finished or the record has been dropped. So while the enclave withholds posted credits, up to four released records wait in the TX queue, a fifth can have started, and every later verified record waits in its buffer.

An open buffer that has waited longer than ``HOLD_TIMEOUT`` microseconds since its first piece is scrubbed, freed and counted as ``HOLD_TIMEOUT`` on side H. It is freed no earlier than the set time and no later than 1.5 times the set time plus 2 microseconds. When the host link goes down, every open buffer is scrubbed and freed, and each one counts as ``LINK_DOWN_DROP`` on side H.

Posted ordering is kept across the stage. A piece that closes no record retires its posted number at once. A piece that closes records gives its number to their releases or drops, in record order, and posted TLPs that arrived after the piece leave after those releases. Sealed TLPs toward the enclave on side E are therefore in the order in which their records were closed.

Sealed reads
~~~~~~~~~~~~

A memory read from side E to a valid, read-enabled sealed segment is a sealed read. The bridge reads every record that the request touches from the host in whole, with its metadata, checks the tag and returns the requested bytes decrypted. Sealed reads use the translated address of the record, the metadata address of Record format (``m`` must be at least 8), the context's send salt, and the key slot of the epoch found in the metadata: the current epoch or, during grace, the previous one. The key slot, its validity and the epoch rule are looked up once, when the record's data read is issued, and that lookup decides the record's key even if grace ends before its data arrives. Metadata bytes 12 to 15 are ignored. Sealed reads are not checked against the anti-replay window.

Each record costs the host these reads, and each read takes one of the 32 outbound tags until its data has been used:

.. list-table:: Host reads of a sealed read
   :header-rows: 1
   :widths: 20 80

   * - Read
     - Content
   * - metadata group
     - the metadata of the records of the request that lie in one aligned block of eight records (four when the host's max read request size is 128 bytes), as one read of 32 bytes per record. At most four groups, over all sealed reads in progress, are in flight or waiting for their records, so up to three are read ahead of the group whose records are next. The tag of a group is free again once its metadata has arrived.
   * - record data
     - the whole 256-byte record, issued only after the metadata of its group has arrived. When the host's max read request size is 128 bytes, the record is read as two 128-byte halves with the same tag, and the second half is requested after the first has fully arrived.

Reads leave the enclave's NP queue in order. A sealed read is in progress from the cycle in which it leaves the queue until its last host read has been issued or it has ended, and its data and tag checks may still be running after that. A sealed read leaves the queue as soon as fewer than four sealed reads are in progress, so a later read is never held behind a sealed read whose metadata has not arrived, and a plain read behind it is split as soon as a tag is free. The host reads of the sealed reads in progress are issued as their metadata arrives and tags are free, one a cycle at most: a second half first, then a metadata read while fewer than four groups are in flight, then the data read of a record whose group has arrived, each for the oldest sealed read that can take it. Host reads of a later read, plain or sealed, can therefore leave before the data reads of an earlier sealed read, and the data reads of one sealed read leave in address order.

While closed inbound records wait for verify, the data reads of new records (not second halves) are spaced at least 68 cycles apart, four cycles for each of the 17 blocks that a record's tag check hashes. Inbound verification then keeps at least half of the inbound direction's GHASH slots, which come every other cycle while the outbound direction hashes.

Completions of different records may arrive interleaved in any order that PCIe allows, and completions of one record may be split at any RCB. On a pass the requested bytes leave as completions that follow the rules of Reads. Records of one request are returned in address order.

The first data beat of a record's first completion leaves within 32 cycles of the later of these two events, when E TX has no other earlier TLP queued and credits are available:

- the record's last completion beat on H RX
- the moment when the last host posted write toward E TX that entered before that beat has left E TX or has been dropped

The wait for those posted writes comes from the rule of Ordering that a completion never passes an earlier posted write, and it is not part of the 32 cycles. An inbound record counts from the TLP that completes it, which is released or dropped after verify. A data or metadata TLP that completes no record retires at once, so the completion does not wait for it.

The first completion of a record is prepared while its tag check runs and leaves only after a pass, so a completion of another read can wait behind it until that check ends.

When a sealed read ends, by its last completion or by its Completer Abort, its host reads that have not been issued are never issued. Host reads already issued are tracked until their data arrives or they time out, and their data is discarded.

A sealed read ends with exactly one Completer Abort, and its remaining data is discarded, when one of its records meets any of these cases. Completions for records before the failing one may already have left. The read counts the case of the record that ends it, once, however many of its records meet a case. Its other records count nothing, including those whose tag check was running or fails after the read has ended, so a read that ends by a timeout, a link down, a poisoned completion or a completion error counts no tag failure.

.. list-table:: Sealed-read failures
   :header-rows: 1
   :widths: 55 45

   * - Case
     - Counted as
   * - the tag does not match, the epoch is neither the current nor (during grace) the previous one, the slot holds no valid key, the salts are equal, or the context is zeroized between the data read and the tag check
     - ``TAG_FAIL`` on side E, ``CTX_TAG_FAIL_COUNT`` and ``CTX_QUARANTINE_FAILS``
   * - the context is quarantined when the tag is checked
     - ``SEALED_DROP`` on side E and ``CTX_DROP_COUNT``
   * - a metadata or data completion is poisoned
     - ``POISON_DROP`` on side E
   * - a metadata or data completion has status UR or CA
     - ``CPL_ERROR`` on side E
   * - completion timeout or host link down
     - as for plain reads

A record holds its key slot (``CTX_HOLDS``) from the issue of its data read until its tag check has finished or its read has ended, so a key write to that slot is refused meanwhile. Timeout, link down and the rule of one final completion apply to sealed reads as they do to plain reads.

Sealed-path registers
~~~~~~~~~~~~~~~~~~~~~

These registers exist only in side E's BAR0. Side H reads zero at these offsets and its writes are ignored.

.. list-table:: Global sealed-path registers
   :header-rows: 1
   :widths: 12 24 10 54

   * - Offset
     - Name
     - Access
     - Meaning
   * - 0x05C
     - ``VECTOR_SEAL``
     - RW
     - [4:0] vector of the sealed-path interrupt; reset 4
   * - 0x078
     - ``SEAL_EVENT``
     - RW1C
     - [0] key write refused, [1] sealed write dropped for no key, [2] sealed write dropped at the exhaustion limit, [3] sealed write dropped for quarantine, [4] a context entered quarantine
   * - 0x07C
     - ``SEAL_EVENT_MASK``
     - RW
     - [4:0] 1 masks the event from the sealed-path interrupt; reset 0x1F
   * - 0x640
     - ``SEAL_GRACE``
     - RW
     - [15:0] grace period after a rollover, in microseconds; reset 1,000
   * - 0x644, 0x648
     - ``SEAL_LIMIT_LO``, ``_HI``
     - RW
     - exhaustion limit, bits 31:0 and 63:32; reset 0xFFFF_FFFF_FFFF_FFFF
   * - 0x650
     - ``KEY_REFUSAL``
     - RW1C
     - the latest refused key write: [31] valid, [19:16] context, [8] slot, [1:0] reason; writing 1 to bit 31 clears it
   * - 0x654
     - ``KEY_STATUS``
     - RO
     - [15:0] context c is enabled
   * - 0x6A0
     - ``HOLD_TIMEOUT``
     - RW
     - [15:0] hold timeout of an open buffer, in microseconds; reset 1,000
   * - 0x6A4
     - ``QUARANTINE_THRESHOLD``
     - RW
     - [7:0] tag failures that quarantine a context, 0 for never; reset 16
   * - 0x6A8
     - ``QUARANTINE_STATUS``
     - RW1C
     - [15:0] context c is quarantined; writing 1 to bit c releases it and clears its ``CTX_QUARANTINE_FAILS``
   * - 0x6AC
     - ``HOLD_STATUS``
     - RO
     - [4:0] free hold buffers

.. list-table:: Per-context key registers at 0x2000 + 0x40 c
   :header-rows: 1
   :widths: 12 24 10 54

   * - Offset
     - Name
     - Access
     - Meaning
   * - +0x00
     - ``CTX_SALT_SEND``
     - RW
     - salt of records that the bridge seals; reset 0
   * - +0x04
     - ``CTX_SALT_RECEIVE``
     - RW
     - salt of records that the bridge opens; reset 0
   * - +0x08
     - ``CTX_EPOCH``
     - RO
     - current epoch
   * - +0x0C
     - ``CTX_KEY_STATUS``
     - RO
     - [0] slot 0 valid, [1] slot 1 valid, [2] active slot, [3] rollover pending, [4] grace running, [5] counter at the limit, [6] outbound record open
   * - +0x10, +0x14
     - ``CTX_COUNTER_LO``, ``_HI``
     - RW
     - the counter that the next record will use; a write of ``_LO`` is held, and the next write of ``_HI`` raises the counter to the written value if that is higher
   * - +0x18
     - ``CTX_CONTROL``
     - WO
     - [0] request a rollover
   * - +0x1C
     - ``CTX_HOLDS``
     - RO
     - [5:0] hold count of slot 0, [13:8] hold count of slot 1

.. list-table:: Per-context seal registers at 0x2800 + 0x40 c
   :header-rows: 1
   :widths: 12 24 10 54

   * - Offset
     - Name
     - Access
     - Meaning
   * - +0x00, +0x04
     - ``CTX_REPLAY_MARK_LO``, ``_HI``
     - RW
     - the anti-replay high-water mark; a write of ``_LO`` is held, and the next write of ``_HI`` restores the mark: the mark becomes the larger of the stored and the written value, and every counter at or below the written value counts as seen (see Inbound records)
   * - +0x08
     - ``CTX_REPLAY_STATUS``
     - RO
     - [0] a record has been accepted or a mark restored since reset
   * - +0x10
     - ``CTX_DROP_COUNT``
     - RO, write clears
     - sealed TLPs of the context dropped in either direction for any reason other than a tag failure or replay, and sealed reads aborted because the context was quarantined; 16 bits, saturating
   * - +0x14
     - ``CTX_TAG_FAIL_COUNT``
     - RO, write clears
     - inbound records and sealed-read records that failed their tag check; 16 bits, saturating
   * - +0x18
     - ``CTX_REPLAY_COUNT``
     - RO, write clears
     - inbound records refused as replays; 16 bits, saturating
   * - +0x1C
     - ``CTX_QUARANTINE_FAILS``
     - RO
     - [7:0] tag failures since the context was last released from quarantine, saturating

A context is quarantined when ``CTX_QUARANTINE_FAILS`` reaches a nonzero ``QUARANTINE_THRESHOLD``, and ``SEAL_EVENT[4]`` is set. A quarantined context drops its sealed writes in both directions and aborts its sealed reads until you release it.

The sealed-path interrupt follows the rules of the other interrupt sources: an unmasked ``SEAL_EVENT`` bit that is set by an event requests vector ``VECTOR_SEAL`` on side E.

Rules of the sealed path
~~~~~~~~~~~~~~~~~~~~~~~~

These rules hold throughout:

- A key and IV pair is never used twice, and a counter never wraps.
- A key write to a slot is refused while any record or sealed read that was verified, or is being verified, under that slot has not finished, even after the grace period has ended.
- No inbound sealed byte leaves before its record's tag check has passed. A closed record takes no further writes.
- A hold buffer is zero before it is reused.
- A record under the previous epoch that reaches verify after the grace period has ended fails as a tag failure.
- A counter equal to the anti-replay mark is refused as already accepted, and a counter 64 or more below the mark is a replay. A counter exactly 63 below the mark is inside the window.

When several of these meet in one cycle, the outcome is as follows:

.. list-table:: Sealed-path collisions
   :header-rows: 1
   :widths: 50 50

   * - Events in the same cycle
     - Outcome
   * - a key write or zeroize and a record start of the same context
     - free: the record uses the old or the new state, never a mix, and a slot cleared under a TLP in flight ends it with ``nullify``
   * - a rollover request and a record start of the same context
     - free: the rollover takes effect before this record or at its end
   * - a counter restore and a record start of the same context
     - free: the record uses the counter before or after the restore, and the counter afterwards is above every counter used
   * - a quarantine release and a tag failure of the same context
     - the context is released and the failure counts toward the next quarantine
   * - a zeroize and the tag check of a sealed read of the same context
     - free: the read passes or ends with a Completer Abort, and no byte decrypted with a cleared key leaves
   * - a counter clear and an event of that counter
     - the counter reads 1

