Guava-NTB interface specification
=================================

Guava-NTB is a PCIe Gen4 x4 non-transparent bridge that sits between two endpoint controllers. Side E faces the enclave and side H faces the host. Traffic from E to H is called outbound and traffic from H to E inbound. The bridge forwards memory reads and writes through translated windows, answers BAR0 register accesses itself, and seals the traffic of sealed windows with AES-256-GCM.

This document specifies what you see at the ports and registers. Every number that a testbench needs is given here once. Where two requests can meet on one address or resource, the outcome is stated, or the order is stated to be free.

Clock and reset
---------------

The bridge has one clock (``clk``, 533 MHz target) and one asynchronous active-low reset (``rst_n``), which is released through a two-stage synchronizer. There is exactly one reset domain, so no part of the bridge can be reset alone.

While ``rst_n`` is low, and for up to 96 cycles after it rises (while the hold buffers are scrubbed), every ready output is low, every valid output is low, no credit is released and the key port is not ready. A transfer that you offer in the first cycle after reset is held by the valid/ready handshake and is taken when ready rises. Reset returns every register to its reset value, clears every queue and discards every TLP in flight. Macro contents are not cleared, but no field whose unknown value could forward or release traffic is kept in a macro.

The data ports are timed against the controllers' registers, which must be clocked from the same clock tree as the bridge's registers, with the same latency. The bridge meets the following at the slow and the fast corner, and a controller must meet the rest:

.. list-table:: Port timing at the controllers' registers
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Value
   * - input arrival, latest
     - 30 % of the period (563 ps) after the clock edge
   * - input change, earliest
     - 32 ps after the clock edge (the fast-corner clock-to-output of a DFFHQNx1 register), at every corner
   * - input drive
     - a DFFHQNx1 register's output
   * - output required, latest
     - 30 % of the period before the next clock edge
   * - output steady, at least
     - 30 ps after the clock edge (the largest hold time of a DFFHQNx1 register for transitions up to 80 ps)
   * - output load
     - 0.62 fF, the data pin of one DFFHQNx1 register

These are the figures that the layout is timed with (``make pnr``). A controller whose registers launch earlier, need more hold time, drive the inputs more weakly or load the outputs more heavily must make up the difference on its own side of the ports.

Ports
-----

Each side has the same port groups. The prefix ``ectl`` names the enclave controller, ``hctl`` the host controller, ``brg`` the bridge and ``kmgr`` the key manager. Signals are named source, destination, meaning. The table lists side E; side H has the same ports with ``hctl`` in place of ``ectl``. Struct types are defined in the package ``gva_pkg``. The copy engine works inside the bridge and adds no port.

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

On TX the bridge keeps, per type, the cumulative credits that it has consumed. The controller reports on ``ectl_brg_tx_credit`` the credits that it consumes for TLPs of its own (MSI-X writes, configuration completions), and the bridge adds them to its own count. The controller must raise ``own_consumed`` no later than the cycle in which it commits its own TLP, and the bridge uses the new value from the next cycle on. The bridge registers the limits and uses a new limit from the next cycle on. A TLP that needs ``n`` credits of a type may be sent only when the type is infinite or ``(limit - (consumed + own_consumed + n)) mod 2^w <= 2^(w-1)``, where ``w`` is 8 for headers and 12 for data. The check applies in the cycle before TX first sees the TLP's sop beat, however long the TLP has waited inside the bridge, so a TLP whose sop beat is first offered in cycle ``f`` fits with the ``own_consumed`` of cycle ``f - 1``. The controller can therefore commit its own TLP in any cycle in which its credits cover it after every TLP that it has taken from the bridge and the sop beat that TX shows in that cycle, if any, and the two never exceed a limit together. Header credits count TLPs and data credits count 4-DW units, rounded up. While a side's link is down, the bridge holds its consumed counts of that side at zero, so the controller must start its limits and ``own_consumed`` counts afresh from the flow-control initialization that follows link up. A TLP counts against the credits of the link on which TX takes its sop beat. One that stays offered over a link down (see Link events) and that TX takes in a cycle in which ``link_up`` is high again counts against the new link, and one whose sop beat TX takes while ``link_up`` is low counts against none. A TLP that ends with ``nullify`` consumes no credits, and the rule above does not apply to it.

On RX the bridge releases credits with one-cycle pulses on ``brg_ectl_rx_credit``. PH and PD are released when the posted TLP's eop beat has been taken, with PD equal to the length field in 4-DW units for a TLP with data and zero for one without. NPH (and NPD for an NP request that carries data) is released when the request leaves the NP ingress queue. For a request that the bridge answers itself, a UR or a register read, NPH is released when its completion leaves toward TX, and NPD when the bridge has taken the request. Completion credits are infinite, because completion space is reserved when a read is forwarded. The NP ingress queue holds 16 requests, and you must not advertise more than 16 NPH credits on a side. A completion that the bridge makes waits for the posted writes of the other side that entered before it (see Ordering), in a queue of 16 completions of its kind, and holds its NPH credit meanwhile. Posted TLPs are therefore never held behind an NP request or behind such a completion, as long as the controller keeps within that rule.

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

Every TLP that arrives on RX gets exactly one verdict. The checks are made in the order of the table, and the first one that applies decides. A posted TLP that is not forwarded is dropped. An NP request that is not forwarded gets one completion with status UR from the bridge (with the byte count and lower address that Reads gives), and no other TLP. The verdict's event is counted in the counters of the side where the TLP entered, and a dropped or refused TLP is logged in that side's first-error log.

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

The copy engine's spill writes and fill reads pass the same checks, except that a spill write is checked against the record size instead of the max payload size, a fill read against 4 KiB instead of the max read request size, and the requester-ID check is skipped. A request of the engine that is not forwarded is reported to the engine and gets no UR, count or log entry (see Copy errors).

A TLP is malformed when any of these holds:

- Fmt/Type is a reserved encoding.
- A request or completion with data has a payload whose DW count differs from its length field.
- A write or completion carries more than the side's max payload size.
- A read asks for more than the side's max read request size.
- A request crosses a 4 KiB boundary.
- Byte enables break the PCIe rules: length 1 with a nonzero last BE, or length above 1 with a zero first or last BE.

A TLP with a reserved Fmt/Type is handled as posted: it is dropped and counted as ``MALFORMED``, its PH and PD credits are released, and no completion is sent.

A posted TLP whose payload turns out to be shorter or longer than its length field may already be leaving on TX. The bridge then ends it with ``nullify``, so it is dropped all the same.

Forwarding
----------

A forwarded request leaves on TX of the other side with the translated address, the other side's bus/device/function number as requester ID, and its own TC, attributes, EP bit, length and byte enables. The bridge uses a 3DW header when the translated address is below 4 GiB, and a 4DW header otherwise. A forwarded write has tag 0. A poisoned write to a plain window is forwarded with EP set.

The bridge splits a posted write that exceeds the egress side's max payload size. Pieces end on boundaries that are multiples of the max payload size. Each piece carries 0xF as first and last byte enable, except that the first piece keeps the original first BE and the last piece the original last BE. A one-DW piece has last BE 0 and, when it is both the first and the last DW, first BE equal to the original first BE AND the original last BE. When a write must be split, the bridge waits for its whole payload before it sends the first piece.

Plain 256-byte writes pass in cut-through mode. Back-to-back 256-byte writes leave without an idle beat between them, and the first beat of a write leaves within 12 cycles of its first beat on RX, when the egress side has credits and ready.

Reads
-----

A forwarded read is split into sub-requests that end on boundaries of 256 bytes or of the egress side's max read request size, whichever is smaller. Each sub-request carries a bridge tag: bits 4:0 are the tag index (32 per direction) and bits 7:5 a generation. The bridge keeps the original requester ID, tag, TC, attributes, address and length, and sends completions to the requester with its own bus/device/function number as completer ID.

Completions to the requester are at most the requester side's max payload size, end on 64-byte boundaries (the read completion boundary), and carry the recomputed byte count and lower address. A UR or CA completion carries the byte count of the bytes not yet returned and the lower address of the first of them. Completions of one request leave in address order. Completions of different requests are not ordered against each other, and a request whose data has arrived never waits for another request's data, except behind the first completion of a sealed record whose tag check has not yet ended (see Sealed reads).

A free tag goes first to the sealed reads in progress, in the order that Sealed reads gives, and then to the plain read being split, which left the NP ingress queue after them. The copy engine shares the inbound tags and the walker within the limits of Shared tags and walker entries.

A completion from the completer is matched by tag index, generation and requester ID, and its byte count and lower address must continue the sub-request. A completion that matches nothing (no tag in use, wrong generation or requester ID, or more data than the sub-request asked for) is dropped, counted as ``UNEXPECTED_CPL`` and logged. A poisoned completion of a plain read is forwarded poisoned. A completion with status UR or CA ends the original request with one completion of that status, and the remaining sub-requests stay tracked until they complete or time out. Sub-requests of a plain read that are not yet issued when a UR or CA ends it are still issued, and their completions are discarded. ``CPL_ERROR`` and ``CPL_TIMEOUT`` of a read count on its requester's side.

The completion timeout is set in microseconds, from 50 us to 50 ms, on the time base (``TIME_BASE`` clock cycles per microsecond). A read whose sub-request times out ends with one Completer Abort, and the timeout is counted. The timer counts whole microseconds and visits the tags of a direction in turn, one tag per clock cycle, so a sub-request can time out up to 2 us plus 32 clock cycles after the set value. A matching completion whose header the bridge takes before its sub-request times out is accepted and forwarded, because the sub-request cannot time out until the completion's data has been written. If the sub-request is still incomplete then, it times out at the first visit of its tag after the data is written. A completion whose header is taken in the clock cycle of the timeout or later is dropped and counted as ``UNEXPECTED_CPL``. The Completer Abort leaves the bridge more than the set value after the sub-request left it. It leaves at most the set value plus 2 us plus 48 clock cycles after, plus 32 clock cycles for every visit of the tag after the set value that finds a completion with the tag's index being checked or written, unless the requester side holds the completion back. An index's generation advances when a sub-request on it times out, and when its completer's link goes down while the sub-request still waits for data, so that a late completion never matches a later read on the same index. An index whose generation would wrap rests until a full timeout period has passed. The exception is a read header that TX still offers after the completer's link fell (see Link events). Its read is answered at the link down like the others, but the index keeps its generation and stays in use until a completion for it arrives, which is discarded without a count whatever its status, or until it times out, which is not counted and advances the generation. If TX takes that header while ``link_up`` is low, the index is released with the next generation at once.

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
- The copy engine's spill writes and fill reads are numbered in the outbound flow like the enclave's TLPs. Its reads of enclave memory carry the inbound flow's posted number, and its writes to enclave memory are ordered by the local stamp of tx_order(E) (see Ordering of engine traffic).

Link events
-----------

When the host link goes down, the bridge drops and counts (``LINK_DOWN_DROP``, on side E) every outbound posted write, flushes the H TX queues, and answers with one Completer Abort every outstanding outbound read that has reached the tag allocator or reaches it while the link is down, and forwards one that is still in the NP ingress queue when the link comes back up. When the enclave link goes down, it drops and counts (on side H) every inbound posted write, flushes the E TX queues and answers with one Completer Abort every outstanding inbound read that has reached the tag allocator or reaches it while the link is down, and forwards one that is still in the NP ingress queue when the link comes back up, and it zeroizes every sealed context and scrubs every hold buffer. A queue is flushed by discarding its TLPs. A change of a side's ``link_up`` applies to each posted TLP as it enters that side's TX queue, and a metadata write is dropped whenever the TLP that completed its record was dropped or flushed. A TLP that enters within 1 cycle of the change may be forwarded, flushed or dropped. A TLP may still be offered on that side's TX up to 1 cycle after ``link_up`` falls. One whose beats were all offered by then leaves whole when TX takes it, and any other TLP that had started to leave ends with ``nullify``. Such a TLP stays offered until TX takes it, however long the link stays down. If TX takes its sop beat only after ``link_up`` has risen again, which can happen only to a TLP of one beat (a read header, or a completion without data), it leaves on the new link and takes its credits. When the link comes back up, forwarding resumes with the configuration unchanged. Either link event stops the copy engine's descriptors in flight as Link events, keys and reset describes.

Link-down drops are counted and not logged in ``FIRST_ERROR``. A sealed record is still sealed while the host link is down and takes its counter, and its data and metadata writes each count ``LINK_DOWN_DROP``. A write that is flushed from a TX queue is discarded without a count.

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
     - [0] the other side's link went down, [1] it came up. A link that is up when reset ends sets [1].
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

Every event is counted, also when every unit of a side reports every event in every cycle. A counter saturates at 0xFFFF_FFFF, and a write with any byte enable set clears it. A counter read may include events that arrive while the read is in progress, and it never returns less than an earlier read of the same counter unless the counter was cleared between the two. Reads of side E's view of side H's counters at 0x300 follow the same rules.

Interrupts
~~~~~~~~~~

A side requests an interrupt vector when an unmasked status bit is set by an event (a doorbell rung, a message written, a link event, or a header logged in ``FIRST_ERROR``), and when a mask bit is cleared while its status bit is set. An event raised while an earlier request of its source waits to be picked is merged into that request, which is then ordered after the newest event. An event raised after the pick produces one more request, so a source can have up to three requests in flight. Every unmasked doorbell ring and message requests the interrupt, also when its status bit is already set. Each source has its own vector register.

Enclave-only controls
~~~~~~~~~~~~~~~~~~~~~

These registers exist only in side E's BAR0. Side H sees its own side's translation block (0x500 to 0x5FF, LUT and requester tables) read-only at the same offsets, reads zero elsewhere in these ranges, and its writes there are ignored. Side E also sees side H's counters read-only at 0x300 to 0x33C. Writes to side E's view of side H's counters are ignored.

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

A segment's base is written in two steps. A write of ``SEGMENT_BASE_LO[n]`` is held, and the next write of ``SEGMENT_BASE_HI[n]`` stores both halves at once. A lookup in between sees the old base. Write ``SEGMENT_BASE_LO[n]`` and then ``SEGMENT_BASE_HI[n]`` of the same segment, each with all byte enables set. Any other sequence leaves the stored value undefined. You should clear the segment's valid bit while you change its base.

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

The controls of the sealed path are specified with it and occupy 0x640 to 0x6FF. The copy engine's registers occupy 0x700 to 0x73C (see Copy registers).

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

The first data beat of a record's first completion leaves within 32 cycles of the later of these two events, when E TX has no other earlier TLP queued, credits are available and no block of another record waits to be hashed:

- the record's last completion beat on H RX
- the moment when the last host posted write toward E TX that entered before that beat has left E TX or has been dropped

The wait for those posted writes comes from the rule of Ordering that a completion never passes an earlier posted write, and it is not part of the 32 cycles. While the outbound direction seals, the verifier gets every other hash slot and cannot keep up with host data at full rate, so blocks of several records can wait. Four one-record sealed reads whose 64-byte completions arrive back to back beside full-rate outbound sealing, with E TX otherwise idle, take 46 to 86 cycles from a record's last completion beat, and at most 57 cycles from the later of that beat and the end of the previous completion on E TX (``top_sealed_read_perf_together``). An inbound record counts from the TLP that completes it, which is released or dropped after verify. A data or metadata TLP that completes no record retires at once, so the completion does not wait for it.

The first completion of a record is prepared while its tag check runs and leaves only after a pass, so a completion of another read can wait behind it until that check ends.

When a sealed read ends, by its last completion or by its Completer Abort, its host reads that have not been issued are never issued. Host reads issued before the end can still leave H TX after its Completer Abort. They are tracked until their data arrives or they time out, and their data is discarded.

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
     - the counter that the next record will use; a write of ``_LO`` is held, and the next write of ``_HI`` raises the counter to the written value if that is higher. Write ``_LO`` and then ``_HI`` of the same context, each with all byte enables set. Any other sequence leaves the stored value undefined.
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
     - the anti-replay high-water mark; a write of ``_LO`` is held, and the next write of ``_HI`` restores the mark: the mark becomes the larger of the stored and the written value, and every counter at or below the written value counts as seen (see Inbound records). Write ``_LO`` and then ``_HI`` of the same context, each with all byte enables set. Any other sequence leaves the stored value undefined.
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


Copy engine
-----------

The copy engine moves whole sealed records between enclave memory and the sealed segments of side E's LUT window, so that the enclave CPU does not have to touch each record. You write 32-byte descriptors into a ring in enclave memory and then the ring's producer index into BAR0 of side E. The engine fetches the descriptors, carries them out in ring order, writes a status word back into each one, advances the consumer index and can raise an interrupt. It has two operations:

- Spill reads plaintext records from enclave memory and writes each one as a 256-byte posted write to its window offset in the LUT window. The outbound stage seals it as a new record, with its own counter and its metadata write behind it, exactly as it seals an enclave write.
- Fill reads records of the LUT window as sealed reads and writes the verified plaintext to enclave memory. A record that fails its tag check is never written.

The engine needs 256-byte records. At the formal sizes its spill writes are refused as ``MALFORMED``. The engine has no cipher, hash or data buffer of its own. Its requests use the paths of side E's own traffic, and a record's data streams through it with its header rewritten. It works inside the bridge and has no port of its own.

The engine moves sealed data only. Every spill write and fill read must hit a valid sealed segment in the lower half of the LUT window whose write enable (spill) or read enable (fill) is set, and any other request is refused, so the engine cannot move enclave plaintext to the host. Direct windows are never used.

Copy registers
~~~~~~~~~~~~~~

These registers exist only in side E's BAR0. Side H reads zero at 0x700 to 0x73C and its writes there are ignored. Offsets 0x72C to 0x73C read zero on side E, and writes to them are ignored.

.. list-table:: Copy engine registers
   :header-rows: 1
   :widths: 12 26 10 52

   * - Offset
     - Name
     - Access
     - Meaning
   * - 0x700
     - ``COPY_RING_BASE_LO``
     - RW
     - [31:9] ring base bits 31:9, [8:0] read zero; reset 0
   * - 0x704
     - ``COPY_RING_BASE_HI``
     - RW
     - ring base bits 63:32; reset 0
   * - 0x708
     - ``COPY_RING_SIZE``
     - RW
     - [3:0] log2 of the number of descriptors, 4 (16) to 12 (4,096); a write below 4 stores 4 and a write above 12 stores 12; reset 4
   * - 0x70C
     - ``COPY_PRODUCER``
     - RW
     - [15:0] producer index, free-running modulo 2^16; reset 0
   * - 0x710
     - ``COPY_CONSUMER``
     - RW
     - [15:0] consumer index, free-running modulo 2^16, the index of the next descriptor to retire; reset 0
   * - 0x714
     - ``COPY_CONTROL``
     - RW
     - [0] ``ENABLE``, [1] ``IRQ_ENABLE``, [12:8] ``VECTOR``; reset 0
   * - 0x718
     - ``COPY_STATUS``
     - RO
     - [1:0] ``STATE``, [7:4] ``CAUSE`` of the stop (see Copy errors), [31:16] index of the failing descriptor; reset 0
   * - 0x71C
     - ``COPY_ERROR_CLEAR``
     - WO
     - writing 1 to [0] while ``STATE`` is ``STOPPED`` returns ``STATE`` to ``IDLE`` and ``CAUSE`` to 0; reads zero
   * - 0x720
     - ``COPY_RECORDS_SPILLED``
     - RO, write clears
     - spill records whose metadata write has been sent on H TX; 32 bits, saturating
   * - 0x724
     - ``COPY_RECORDS_FILLED``
     - RO, write clears
     - fill records whose every byte has been written into the enclave's posted TX queue; 32 bits, saturating
   * - 0x728
     - ``COPY_DESCRIPTORS_FAILED``
     - RO, write clears
     - descriptors whose status word was written with a nonzero cause, cancelled ones included; 32 bits, saturating

.. list-table:: Engine states in ``COPY_STATUS``
   :header-rows: 1
   :widths: 10 20 70

   * - Value
     - State
     - Meaning
   * - 0
     - ``IDLE``
     - nothing in flight and no error
   * - 1
     - ``RUNNING``
     - a descriptor fetch or a descriptor that has not retired is in flight
   * - 2
     - ``STOPPING``
     - an error was found, and the requests in flight are ending
   * - 3
     - ``STOPPED``
     - stopped by an error, waiting for ``COPY_ERROR_CLEAR``

Writes of ``COPY_RING_BASE_LO``, ``COPY_RING_BASE_HI``, ``COPY_RING_SIZE`` and ``COPY_CONSUMER`` take effect only while ``STATE`` is ``IDLE`` and ``ENABLE`` is 0, and are ignored otherwise. A write of ``COPY_CONSUMER`` also sets the index of the next descriptor to fetch. ``COPY_PRODUCER`` and ``COPY_CONTROL`` can be written at any time. The ring base reads back as written. The engine takes the bits of the base below the ring's size in bytes (32 times the number of descriptors) as zero, so you should align the base to that size. The failing index in ``COPY_STATUS`` keeps its value through ``COPY_ERROR_CLEAR`` until the next stop.

The three counters follow the rules of the event counters in Common registers. They are cleared by a write with any byte enable set, and an event in the cycle of the clear leaves the counter at 1.

Descriptors
~~~~~~~~~~~

Descriptor ``i`` (a free-running 16-bit index) sits at ring base + (``i`` mod ring size) * 32 in enclave memory. Its DWs are little-endian.

.. list-table:: Descriptor
   :header-rows: 1
   :widths: 10 12 78

   * - DW
     - Bits
     - Field
   * - 0
     - [3:0]
     - operation: 1 spill, 2 fill
   * - 0
     - [7:4]
     - reserved, zero
   * - 0
     - [8]
     - interrupt flag: request the engine's interrupt when the descriptor retires
   * - 0
     - [15:9]
     - reserved, zero
   * - 0
     - [31:16]
     - length in whole records of 256 bytes, 1 to 65,535
   * - 1
     - [31:0]
     - reserved, zero
   * - 2, 3
     - [63:0]
     - enclave address of the first record; bits 7:0 zero
   * - 4, 5
     - [63:0]
     - window offset of the first record in the LUT window of side E; bits 7:0 zero
   * - 6
     - [31:0]
     - status, written by the engine; you write it zero, and the engine ignores what it reads there
   * - 7
     - [31:0]
     - reserved, zero

Record ``k`` of a descriptor (0 to length - 1) is the 256 bytes at enclave address + 256 ``k`` and at window offset + 256 ``k``.

A descriptor has a format error when its operation is neither 1 nor 2, a reserved bit is set, its length is 0, bits 7:0 of its enclave address or window offset are not zero, or its enclave range (enclave address + 256 * length) passes 2^64. A descriptor with a format error issues nothing, and its status is written with cause ``FORMAT`` and 0 records done.

When a descriptor retires, the engine writes its status word into DW6 as a one-DW posted write to ring base + slot * 32 + 24, with first byte enable 0xF.

.. list-table:: Status word
   :header-rows: 1
   :widths: 14 86

   * - Bits
     - Field
   * - [0]
     - ``DONE``, always 1
   * - [3:1]
     - zero
   * - [7:4]
     - ``CAUSE``, 0 on success (see Copy errors)
   * - [15:8]
     - zero
   * - [31:16]
     - records done before the first failure, the descriptor's length on success

Running the ring
~~~~~~~~~~~~~~~~

To start the engine you program the ring base and size with ``ENABLE`` at 0, write ``COPY_CONSUMER`` and ``COPY_PRODUCER`` with the ring's first index if it is not 0, set ``ENABLE``, and then write ``COPY_PRODUCER`` past the descriptors that you have written. The number of pending descriptors is (``COPY_PRODUCER`` - ``COPY_CONSUMER``) mod 2^16, and it must not exceed the ring size.

The engine fetches descriptors while all of these hold: ``ENABLE`` is 1, ``STATE`` is ``IDLE`` or ``RUNNING``, the enclave controller's bus master enable is set, the enclave link is up, and the fetch index differs from ``COPY_PRODUCER``. A fetch is one read of enclave memory of up to four descriptors (128 bytes). It never reaches past the end of the ring, past ``COPY_PRODUCER`` or across a 256-byte boundary of the ring, and it never fetches more descriptors than there are free places among the four that can be in flight. A fetch that has been issued counts as fetched, even if you clear ``ENABLE`` before its data returns.

Clearing ``ENABLE`` stops further fetches, and the descriptors already fetched run to their end. You must only advance ``COPY_PRODUCER``. A producer index that lies behind ``COPY_CONSUMER`` gives a pending count above the ring size, which is a format error (see Copy errors). A producer index between ``COPY_CONSUMER`` and the fetch index is not detected, and you must not write one.

Up to four descriptors are in flight. The engine issues requests in ring order, and the records of one descriptor in ascending order. Spill writes leave in the order in which their enclave reads complete, which can differ from record order. A descriptor is checked for format errors when it reaches issue, which is after every request of the descriptors before it has been issued. Descriptors of the same operation overlap, so a descriptor's requests are issued while the data of earlier ones is in flight. A descriptor whose operation differs from that of the descriptor before it issues its first request only after every request of the earlier descriptors has ended:

- a read, when its final completion has arrived at the engine
- a spill write, when the outbound stage has reported its outcome and, for a sealed record, tx_order(H) has reported its metadata write sent or flushed
- a fill write, when its first beat has entered the enclave's posted TX queue

This drain keeps a fill write from passing an earlier spill read of the same memory, and a fill read of the host from passing an earlier spill write of the same record, because posted writes may pass reads.

Spill issues one read of 256 bytes of enclave memory for each record. The read is split at the enclave's max read request size and can return as several completions, but the engine forwards the record only when all 256 bytes have arrived. It then sends the record as one 256-byte posted write to its window offset, which is merged with the enclave's own posted TLPs at TLP boundaries and numbered in the outbound flow like them. The outbound stage seals it as a new record of the segment's context without touching that context's open record, takes a counter for it, and sends its metadata write behind it. The sealed TLP and its metadata write carry TC 0 and no attributes. A spill record is done when tx_order(H) reports that its metadata write has been sent on H TX, or when its drop or flush is reported.

Fill issues one sealed read of up to 4 KiB for each run of records that lies within one 4 KiB block of the window offset, so a 4 KiB-aligned descriptor of 16 records is one read. Fill reads are walked as sealed reads (see Sealed reads) and follow all of their rules. The plaintext returns in completions of at most 256 bytes and at most the enclave's max payload size, which never cross a record boundary and arrive in address order within a read. Each completion is written to enclave memory at enclave address + its offset within the descriptor, as one posted write of the same size. A fill record is done when its last write has entered the enclave's posted TX queue, and a read is done when its last write has entered that queue or its Completer Abort has arrived.

Every TLP that the engine sends on E TX (descriptor fetches, spill reads, fill writes and status writes) carries TC 0, no attributes, byte enables 0xF (last byte enable 0 on a one-DW write) and side E's bus/device/function number as requester ID. It uses a 3DW header when the address is below 4 GiB and a 4DW header otherwise, and reads use the tags of the inbound direction.

A descriptor is done when every one of its records is accounted for. Descriptors retire in ring order. Retiring a descriptor writes its status word into the enclave's posted TX queue, then advances ``COPY_CONSUMER``, and then requests the interrupt if the descriptor's interrupt flag and ``IRQ_ENABLE`` are both set. The interrupt requests vector ``COPY_CONTROL.VECTOR`` on side E, and follows the rules of Interrupts. In particular an interrupt raised while an earlier one of the engine still waits is merged into it, and the merged request uses the newest vector.

The engine issues no descriptor fetch, spill read or fill read while the enclave controller's bus master enable is 0. Requests already issued run to their end, and the spill writes, fill writes and status writes that follow from them are still sent.

Shared tags and walker entries
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Descriptor fetches and spill reads share the 32 read tags of the inbound direction with host reads of enclave memory. The intake of those tags alternates between the host's requests and the engine's. While a host read waits at the intake, the engine holds at most 24 tags (3 of 4 at the formal size), and the next tag that frees goes to the host read. With no host read waiting, the engine may use every tag.

Fill reads share the four sealed reads in progress of the walker (see Sealed reads) with the enclave's own sealed reads. While an enclave sealed read waits for the walker, fill reads hold at most three entries, and the next entry that frees goes to the enclave's read. With none waiting, fill reads may use all four.

Fill reads also take NP ingress entries of their own, at least two, which are never the 16 that you advertise as NPH credits, and the engine returns no credit for them. The engine's TLPs enter rx_parse(E) between whole TLPs of E RX, taking turns with them.

Each operation alone, over 2,000 records in descriptors of 4 KiB with a 1 us round trip on both links (533 cycles from the beat of a read on TX to the last beat of its completion on RX) and credits that do not limit, the engine spills at most 24 cycles per record and fills at least 45 Gb/s of plaintext. While the engine is idle, every other figure of this specification is unchanged.

Copy errors
~~~~~~~~~~~

.. list-table:: Cause codes
   :header-rows: 1
   :widths: 8 16 76

   * - Code
     - Name
     - Raised by
   * - 0
     - ``NONE``
     - success
   * - 1
     - ``FORMAT``
     - a descriptor with a format error, or a pending count above the ring size
   * - 2
     - ``WINDOW``
     - a spill write or fill read refused because its offset lies outside the lower half of the LUT window, the LUT window is disabled, or the request is unsupported
   * - 3
     - ``SEGMENT``
     - a spill write or fill read refused because its segment is not valid
   * - 4
     - ``PLAIN``
     - a spill write or fill read refused because its segment is valid but not sealed
   * - 5
     - ``ENABLE``
     - a spill write refused because its segment lacks the write enable, or a fill read because it lacks the read enable
   * - 6
     - ``ABORTED``
     - a fill read ended with a Completer Abort or with any other status than SC: a tag failure, a missing key, quarantine, a poisoned or failed host completion, a completion timeout or host link down
   * - 7
     - ``NO_KEY``
     - a spill record dropped by the outbound stage because its context has no key, or discarded by a zeroize
   * - 8
     - ``QUARANTINE``
     - a spill record dropped because its context is quarantined
   * - 9
     - ``EXHAUSTED``
     - a spill record dropped because its context's counter has reached ``SEAL_LIMIT``
   * - 10
     - ``TIMEOUT``
     - a descriptor fetch or spill read of enclave memory that timed out
   * - 11
     - ``CPL_ERROR``
     - a descriptor fetch or spill read whose completion was poisoned or had status UR or CA from the completer
   * - 12
     - ``LINK_DOWN``
     - a spill record dropped or flushed by host link down, or enclave link down
   * - 13
     - ``CANCELLED``
     - a descriptor after the failing one
   * - 14
     - ``MALFORMED``
     - a spill write or fill read refused by decode, or a spill record dropped by the outbound stage for any reason not listed above

When a record or a descriptor fails, the engine issues no further request of the failing descriptor or of any later one. Descriptors before it go on issuing and retire as usual. Every request in flight runs to its end, and the engine meanwhile shows ``STOPPING``. It then writes the status of every descriptor that had reached issue: the failing one with its cause and its records done, the later ones with ``CANCELLED`` and their records done. It advances ``COPY_CONSUMER`` past all of them, sets ``STOPPED`` with the cause and the failing index, and requests the interrupt if ``IRQ_ENABLE`` is set, whatever the descriptors' interrupt flags. A descriptor whose status is written at a stop also requests the interrupt for its interrupt flag, and the stop's request may merge with it.

Records done counts the records of the descriptor, from record 0, that were done before its first failing record. Records after the first failure that were already in flight may still have been sealed and sent to the host, or written to enclave memory, and they are counted in ``COPY_RECORDS_SPILLED`` and ``COPY_RECORDS_FILLED`` but not in records done. In enclave memory, no byte of a fill record that failed its tag check is written, and the records of a failed fill from its first failing record on are otherwise undefined.

When several records fail, the first failure in ring order decides the cause and the failing index: the lowest descriptor index, then the lowest record. A descriptor before the one that failed first can still fail while the engine drains. It then becomes the failing descriptor, and the one found first is written as ``CANCELLED``.

Some failures belong to no descriptor that has started, and no status is written for them:

- A pending count above the ring size, found when the engine would fetch, stops fetching. The descriptors already fetched run to their end and retire, and the engine then stops with ``FORMAT`` and the failing index equal to ``COPY_CONSUMER``.
- A descriptor fetch that fails stops the engine with ``TIMEOUT``, ``CPL_ERROR`` or ``LINK_DOWN``, and the failing index is the first descriptor of that fetch. Descriptors fetched earlier follow the rules above.

Writing 1 to ``COPY_ERROR_CLEAR[0]`` in ``STOPPED`` returns the engine to ``IDLE``, and it fetches again from ``COPY_CONSUMER`` if ``ENABLE`` is set. To skip the failing descriptor you clear ``ENABLE``, clear the error, write ``COPY_CONSUMER`` and then set ``ENABLE`` again.

``COPY_DESCRIPTORS_FAILED`` counts every status word written with a nonzero cause. An internal request that decode, translation or the outbound stage refuses or drops is reported only to the engine. It gets no UR, counts no event on either side, sets no ``SEAL_EVENT`` bit, is not logged in ``FIRST_ERROR`` and does not count in ``CTX_DROP_COUNT``. A fill read that fails is counted as the table of Sealed-read failures gives, like an enclave sealed read, so forged records of a fill count toward quarantine. A fetch or spill read that times out or gets an error completion is counted as a host read of enclave memory would be.

Ordering of engine traffic
~~~~~~~~~~~~~~~~~~~~~~~~~~

Spill writes and fill reads enter the outbound flow through rx_parse(E) and are ordered there like the enclave's own TLPs, in the order in which they were merged. A read or completion toward H that is behind a spill write in that flow never passes its metadata write.

Descriptor fetches and spill reads carry the inbound flow's posted number at their issue, so they leave E TX after every host posted write toward E that entered before they were issued.

Fill writes and status writes carry no posted number. They are merged with the inbound posted stream at TLP boundaries, and host posted writes keep their order among themselves. tx_order(E) orders the engine's writes with a local stamp. It counts the engine's writes as they enter its posted queue, and every NP request, completion and interrupt request that is first offered to it afterwards records that count and leaves only after those writes have been sent or flushed. Nothing that reaches tx_order(E) after an engine write therefore leaves E TX ahead of it, including register-read completions, host reads of enclave memory, completions of the enclave's reads, the engine's interrupt and the engine's own reads.

``COPY_STATUS``, ``COPY_CONSUMER`` and the engine's interrupt change only after the status writes that they report have entered the enclave's posted TX queue. When a register read returns a consumer index of ``n``, the status words of the descriptors before ``n`` are in enclave memory by the time the read's completion arrives.

The table states the outcome wherever the engine and other traffic meet on one record, window offset, context, tag pool or queue.

.. list-table:: Engine and other traffic
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Outcome
   * - an engine spill and an enclave write to the same record
     - free: each is sealed as a record of its own with its own counter, in the order in which rx_parse(E) merged them, and host memory holds what arrived last. If the engine's record lands between the pieces of the enclave's record, host memory holds a mix of the two and a later read of the record fails its tag check, so you must not spill a record that the enclave is writing.
   * - engine spill records of a context between the pieces of an enclave record of the same context
     - the enclave's record stays open and is sealed whole. Each engine record takes its own counter, and counters are taken in the order in which the records start in the outbound stage.
   * - an engine fill and a host write of the same record or of its metadata
     - free: the fill reads what host memory holds when the host answers each read. A record whose data and metadata do not match fails its tag check, the fill read ends with ``ABORTED``, and no byte of that record is written.
   * - a fill write and a host write through a window to the same enclave address
     - free: both TLPs enter the enclave's posted TX queue whole, and enclave memory holds the one sent last
   * - a spill read and a host write to the same enclave memory
     - the read returns the data of every host write toward E that entered before the read was issued; for later writes the order is free
   * - engine reads and host reads of enclave memory sharing the inbound tags
     - free, within the caps of Shared tags and walker entries. Every host read gets a tag, and completions never go to the other requester.
   * - fill reads and enclave sealed reads sharing the walker
     - free, within the caps of Shared tags and walker entries. Plaintext and Completer Aborts of each go only to their own requester.
   * - status or fill writes and an enclave read of a copy register
     - a read that executes before the change returns the old value; one that returns the new value completes after the writes that the change reports
   * - status or fill writes and completions of the enclave's own reads
     - a completion that enters tx_order(E) after an engine write leaves after it
   * - a write of ``COPY_PRODUCER`` and a fetch
     - free: the fetch uses the old or the new value
   * - a write of ``COPY_CONTROL`` that clears ``ENABLE`` and a fetch
     - free: a fetch issued before the write takes effect counts as fetched and its descriptors run
   * - ``COPY_ERROR_CLEAR`` and a stop
     - the clear takes effect only if ``STATE`` is ``STOPPED`` when it executes, and is ignored in ``STOPPING``
   * - a key write, zeroize or rollover and a spill record of the same context
     - as for an enclave record (see Sealed-path collisions)

Link events, keys and reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Host link down drops or flushes the spill records that are in the outbound stage or in tx_order(H), and each fails with ``LINK_DOWN``. A record whose metadata write was flushed fails even if its data write was sent. Fill reads in flight end with a Completer Abort and fail with ``ABORTED``. While the host link is down, new spill records fail in the same way, and new fill reads are answered with a Completer Abort. Descriptor fetches and spill reads are not affected.

Enclave link down stops the engine whatever its state, unless it is already ``STOPPED``, in which case it keeps its cause and index. No status can leave, so the engine cancels every descriptor in flight without a status write. It waits for every request in flight to end, since the read trackers answer each one once, and then sets ``STOPPED`` with cause ``LINK_DOWN`` and the failing index of the oldest descriptor in flight, or ``COPY_CONSUMER`` when none was. Other failures found during this drain do not change the cause. ``COPY_CONSUMER`` does not advance past the cancelled descriptors, so after you clear the error the engine runs them again. A descriptor that retired before the link went down stays retired, although its status write may have been flushed. The zeroize that the link down causes discards the spill records in the outbound stage, while records already in tx_order(H) can still reach the host. Fill writes still in the enclave's posted TX queue are flushed.

A zeroize reaches the engine through the outbound stage and the sealed reads. Spill records of the context that are discarded, or that start while the context has no key, fail with ``NO_KEY``. Fill reads of the context end with a Completer Abort and fail with ``ABORTED``.

Quarantine drops the context's spill records with ``QUARANTINE`` and aborts its fill reads with ``ABORTED``. A counter that reaches ``SEAL_LIMIT`` drops spill records with ``EXHAUSTED``.

A rollover needs nothing from the engine. A spill record takes the epoch, slot and counter of its context when it starts in the outbound stage. Engine records open no record of the context, so a pending rollover does not wait for them. Fill reads are verified under the current epoch or, during grace, the previous one, and a fill record holds its key slot (``CTX_HOLDS``) as an enclave sealed read does.

Reset returns every engine register, including the three counters, to its reset value and discards every descriptor and request in flight.
