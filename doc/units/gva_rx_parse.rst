gva_rx_parse
============

The RX parser takes TLPs from one controller, decodes and checks their headers, numbers posted TLPs, and routes every TLP to its destination after translation. One instance runs per side, with ``SIDE_IS_HOST`` set on side H. It is made of three submodules:

.. list-table::
   :header-rows: 1

   * - Module
     - Role
   * - ``gva_rx_decode``
     - merge of engine requests, header decode, malformed and unsupported checks, BAR to window map, posted numbering, beat framing, posted credit release
   * - ``gva_rx_route``
     - verdict to route, markers, register accesses, the UR completion queue, completion headers, events and the first-error log
   * - ``gva_rx_np_queue``
     - the NP ingress queue of 16 requests and 2 engine reads, with NPH release as a controller request leaves

Operation
---------

A beat is taken from RX into the decode register and sent to the translation unit, which returns it two cycles later from its second stage. The routing stage has no beat register of its own. It decides the route of each beat from the registers of the translation unit and drives the posted stream, the completion stream and the NP queue from them, so the path through parser and translation takes 3 cycles. Every stage holds on backpressure and passes one beat per cycle, so back-to-back 256-byte writes leave without a bubble.

Every posted TLP (memory writes, messages and TLPs with a reserved Fmt/Type) gets the next posted number when its sop beat is taken, and ``rxp_pnum_next`` is the number that the next one will get. Every other TLP carries the current counter in ``desc.pnum`` as its stamp. Each number leaves on the posted stream exactly once with ``last`` set: as the TLP itself, or as a marker (one transfer with sop, eop, ``marker`` and ``last`` set) for register writes and dropped TLPs.

.. list-table:: Routes
   :header-rows: 1

   * - TLP and verdict
     - Destination
   * - posted, forwarded, sealed or metadata
     - posted stream, every beat
   * - posted BAR0 write of 1 or 2 DW
     - register request and a marker, at eop
   * - posted, refused
     - marker at eop, event and error log
   * - read, forwarded (and a sealed read on side E)
     - NP ingress queue, then ``rxp_npt``
   * - read of 1 or 2 DW on BAR0
     - register request
   * - non-posted, refused
     - UR completion queue at eop, event and error log
   * - Cpl or CplD
     - completion stream, every beat, stamped with the own counter taken at entry

The bus master enable of the other side is checked in the routing stage, after the translation unit's checks, which keeps the precedence of the verdict table. It is sampled into a register in every cycle except while a sop beat waits for its destination, so that a change never takes back a beat that is already offered.

A beat that needs two destinations (a register write at eop needs the register request and the marker) is offered to the posted stream only while the register request register is free, so both are taken in the same cycle.

Interface to translation
------------------------

The parser and the translation unit exchange the beat and separate descriptor fields instead of a whole ``gva_desc_t``, so that no header field travels twice beside the beat that carries it.

.. list-table::
   :header-rows: 1

   * - Direction
     - Fields
     - Valid
   * - to translation
     - ``kind``, ``bar``, ``window``, ``verdict``, ``pnum``, ``internal``
     - with sop
   * - from translation
     - ``kind``, ``bar``, ``window``, ``verdict``, ``pnum``, translated ``address``, ``segment``, ``sealed``, ``context``, ``record_index``, ``internal``
     - with sop, and held for every beat of the TLP

The routing stage builds ``gva_desc_t`` for the posted stream and the NP queue from these fields and from the header fields of the sop beat, or of the held header on later beats.

Credits
-------

PH and PD are released one cycle after the eop beat of a posted TLP is taken from RX, with PD equal to the length field in 4-DW units for a TLP with data and zero for one without. NPH is released one cycle after a request leaves the NP queue or a UR completion leaves the UR queue toward tx_order. Both releases can fall in one cycle, so ``nph_count`` can be 2. NPD of a refused request that carries data is released one cycle after its eop beat is taken, because its data is dropped at once.

The parser does not release the NPH of a register read. svc returns it on ``svc_rxp_credit_nph_valid`` as the read's completion leaves, and the bridge adds that pulse to ``rxp_ctl_credit`` of the same side, so the controller sees up to 3 NPH in one cycle.

Every NP request therefore holds its NPH credit until it has left the parser or svc. While the controller advertises at most 16 NPH credits, neither the NP queue nor the UR queue nor the completion queue of svc can fill, so posted TLPs are never held behind a read or behind a completion that the bridge makes.

The queue keeps its descriptors in a ``fakeregfile_64x64`` register file behind ``gva_ram_1r1w`` and uses the RAM's read register as its output stage.

Registers
---------

The wide beat and header registers are clocked through ``gva_clock_gate``, because an ASAP7 flop has no enable.

The decode stage registers the beat and, with the sop beat, only the kind, BAR, window, verdict and stamp. The translation unit reads the header fields from the registered beat.

The posted and completion streams are driven from the second stage of the translation unit through the routing logic, so ``rxp_seal_*``, ``rxp_cpl_*`` and the NP queue push are combinational outputs of registers one stage back. ``rxp_cpl_desc`` is taken from the sop beat, which is the only beat whose descriptor the read path reads. In the same way ``rxp_seal_desc`` is read with sop, and for a marker it carries the fields of the TLP that the marker retires. A marker carries the data of the eop beat that it replaces, which no unit reads.

A register request carries its write data straight from the two collection registers. A data beat of a register write therefore waits until the request before it has been taken, which costs at most one cycle and only when two register writes follow each other closely.

The routing stage keeps only the raw header of the TLP in progress. It reads the translated fields straight from the translation unit, which holds them for every beat of a TLP. The held header is also the header of the error log, since it still names that TLP in the cycle after its eop, when ``rxp_svc_error.valid`` is pulsed. Between pulses the log header follows the TLP in progress.

The table gives the largest register groups of one instance in the whole-design netlist (``make synth``) before and after the routing stage lost its output registers and the descriptor stopped travelling beside the beat.

.. list-table:: Register groups of one instance, in flip-flops
   :header-rows: 1

   * - Group
     - Before
     - After
   * - posted stream descriptor (``rxp_seal_desc``)
     - 180
     - 0
   * - posted stream beat (``rxp_seal_beat``)
     - 131
     - 0
   * - completion stream beat (``rxp_cpl_beat``)
     - 130
     - 0
   * - decode beat (``dec_xlt_beat``)
     - 131
     - 131
   * - held header (``header_q``)
     - 128
     - 128
   * - register request fields and write data
     - 117
     - 117
   * - UR completion header and stamp
     - 61
     - 61
   * - whole instance, unit synthesized alone
     - 1,028
     - 572

Synthesized alone (``bash tools/synth.sh build/synth "gva_rx_parse rtl/rx_parse/gva_rx_parse.f"``), the unit had 2,524 cells and meets 1,876 ps with 9 ps to spare, against 3,261 cells before. Of these cells, 602 are buffers in front of output ports that repeat another port, an input or a constant (294 before). The posted and completion streams repeat the beat and fields of the translation unit, ``rxp_cpl_desc`` repeats bits of the beat, and ``rxp_txo_cpl`` carries 96 constant bits. These buffers disappear in the whole design.

With the UR completion header and stamp moved from flops into the UR queue, the unit synthesized alone has 2,472 cells and 525 flip-flops with 28 ps to spare (``make synth``), against 2,529 cells and 572 flip-flops with 26 ps before.

Engine requests
---------------

On side E the copy engine sends its spill writes and fill reads to an internal input of the parser. The input exists on both sides, but only side E uses it (``COPY_INPUT`` is derived from ``SIDE_IS_HOST``), so on side H its logic is removed and you tie its inputs to zero.

.. list-table:: Engine ports
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Meaning
   * - ``copy_rxp_valid``
     - input
     - ``logic``
     - engine beat valid, raised only when the whole TLP is held inside the bridge; it may drop between beats
   * - ``copy_rxp_beat``
     - input
     - ``gva_beat_t``
     - header beat (MWr64 or MRd64, address = window offset), then payload from lane 0
   * - ``rxp_copy_ready``
     - output
     - ``logic``
     - beat taken
   * - ``rxp_xlt_internal``
     - output
     - ``logic``
     - engine request flag toward translation, with sop
   * - ``xlt_rxp_internal``
     - input
     - ``logic``
     - engine request flag from translation, held for the TLP
   * - ``rxp_copy_refuse_valid``
     - output
     - ``logic``
     - one-cycle pulse per refused engine TLP, no ready
   * - ``rxp_copy_refuse_tag``
     - output
     - ``logic [7:0]``
     - tag of the refused TLP's header
   * - ``rxp_copy_refuse_verdict``
     - output
     - ``verdict_e``
     - reason of the refusal
   * - ``rxp_copy_refuse_write``
     - output
     - ``logic``
     - 1 for a refused MWr

The decode stage picks a source at each TLP boundary and keeps it until the eop beat is taken. When both the controller and the engine offer a TLP, they take turns. A controller beat that arrives while an engine TLP streams waits in the entry skid register, so the ready toward the controller still comes from that register alone. An engine TLP is taken as a hit of the LUT window (BAR 4) with its header address as the window offset, and ``internal`` is set in the fields sent with its sop. The flag travels once per TLP with the other sop fields, and no beat register grows.

An engine write must be a whole number of DWs (first byte enable 0xF, last byte enable 0xF, or 0 for one DW) and must fit inside one record of ``RECORD_BYTES``. It is not checked against the enclave max payload size, and an engine read is not checked against the max read request size. The 4 KiB boundary rule applies to both. Translation skips the requester-ID check and admits an engine request only to a valid sealed LUT segment with the matching enable (see gva_xlate).

Engine posted TLPs are numbered like every other posted TLP, and no PH or PD credit is released for them. An admitted engine write goes to the posted stream with ``desc.internal`` set, and an admitted engine read goes to the NP queue with ``desc.internal`` set.

Engine reads have 2 entries of their own in the NP queue RAM, placed above the 16 controller entries, so they never take space credited to the controller. When both parts hold requests, the output stage reads them in turn. No NPH is released when an engine read leaves. The decode stage admits an engine read only while one of these entries is free, counting an entry from the read's sop until it leaves the queue or is refused. An engine read therefore never waits in the routing stage, where it would stop the controller traffic behind it.

An engine request that is not admitted gets no UR, no event count and no entry in the error log. Instead the routing stage pulses ``rxp_copy_refuse_valid`` one cycle after its eop beat, at most once per cycle. A refused posted TLP still retires its number with a marker, and that marker has ``internal`` clear, so the sealing stage does not report an outcome for it as well.

.. list-table:: Refusal verdicts
   :header-rows: 1

   * - Cause
     - ``rxp_copy_refuse_verdict``
   * - length, byte enables, record size or 4 KiB boundary
     - ``MALFORMED``
   * - not a memory request, or bus master enable of side H clear
     - ``UNSUPPORTED``
   * - LUT window disabled, or offset in its upper half
     - ``WINDOW_MISS``
   * - segment not valid
     - ``SEGMENT_MISS``
   * - write or read enable of the segment clear
     - ``ACCESS_DENIED``
   * - plain segment
     - ``NOT_SEALED``

An engine write whose payload does not match its length reaches the sealing stage with ``nullify`` on its eop beat, like a controller write. The parser does not refuse it, since the sealing stage reports its outcome.

.. list-table:: Engine checks
   :header-rows: 1

   * - Check
     - Where
   * - no engine beat taken while a controller TLP is open and the other way round (``a_merge_*``)
     - ``gva_rx_decode_sva``
   * - PH and PD released only after a controller eop, never after an engine beat (``a_credit_*``)
     - ``gva_rx_decode_sva``
   * - the engine holds each beat until it is taken (``a_copy_hold``)
     - ``gva_rx_parse_sva``
   * - one refusal for every engine TLP that reaches neither the posted stream nor the NP queue, and no other (``a_refuse_*``)
     - ``gva_rx_route_sva``
   * - no UR, event or NPD for an engine request, and an engine entry always free for an admitted read
     - ``gva_rx_route_sva``
   * - engine entries within their 2, no NPH for an engine read (``a_copy_*``, ``a_credit_*``)
     - ``gva_rx_np_queue_sva``

The ``rx_xlate`` unit test sends spill writes alone and merged with controller writes under posted backpressure, and checks the turns, the posted numbers and the credits. It sends engine requests that are refused for every verdict of the table and checks each report and tag, the markers and the absence of UR, events, log entries and credits. It also checks that at max payload 128 a 256-byte engine write passes while a 256-byte controller write is malformed, and that a third engine read waits for an entry while controller reads pass, after which the two queues leave in turn.

Length errors
-------------

The decode stage counts beats from the length field and the first payload lane. When eop comes early, that beat is marked ``nullify``. When the TLP runs past its last expected beat, that beat is sent with eop and ``nullify`` set and the rest of the TLP is discarded. A forwarded posted write or a completion therefore leaves with ``nullify`` on its eop beat, and the TLP is counted as ``MALFORMED``. A read is sent as a single beat, so a read with extra beats gets a UR.

UR completions
--------------

A UR completion carries the requester ID, tag, TC and attributes of the request, with status UR and no data. For a memory read the byte count is that of the whole request and the lower address is address bits 6:2 with bits 1:0 taken from the first byte enable. For I/O and configuration requests the byte count is 4, and for other requests it is the length in bytes. The stamp is ``peer_pnum_next`` when the completion is made, and the completer ID is left zero for tx_order to fill.

The completion is made when the eop beat of the request is taken and waits in the UR queue until tx_order takes it. tx_order holds it until every posted write toward this side that entered before it has left, and those writes can wait behind a read of the other side. The queue has 16 entries (``UR_QUEUE_DEPTH``), as many as the NPH credits that you may advertise, so a completion that waits never stops the RX stream of its side. A refused request waits on RX only while the queue is full, which a controller that keeps within its credits never causes.

The queue is a ``gva_fifo_ram`` with one ``fakeregfile_64x64`` register file. An entry holds the 61 bits that differ between UR completions (byte count, requester ID, tag, lower address, TC, attributes and stamp), and the RAM's read register is the output stage. A completion therefore reaches tx_order two cycles after its request's eop beat, and a full queue drains one completion per cycle.

.. list-table:: UR queue checks
   :header-rows: 1

   * - Check
     - Where
   * - a UR request never waits for room (``a_ur_queue_room``)
     - ``gva_rx_route_sva``
   * - one NPH one cycle after each completion leaves, and no other (``a_ur_credit_on_pop``, ``a_ur_credit_only_on_pop``)
     - ``gva_rx_route_sva``
   * - no push when full, no pop when empty, count and full flag, head held while it waits, entries in order
     - ``gva_fifo_ram_sva``, bound to every ``gva_fifo_ram``

The ``rx_xlate`` unit test holds ``txo_rxp_cpl_ready`` low while 15 refused reads and a refused I/O write fill the queue. It checks that a forwarded write behind them passes, that no NPH is released while they wait and the NPD of the write is released at once, and then that the 16 completions leave back to back and in order with their fields and one NPH each.

Decisions
---------

These points are not fixed by the specification:

- A CplLk or CplDLk is dropped in the parser and counted as ``UNEXPECTED_CPL``, since the bridge never forwards a locked read.
- A completion whose payload does not match its length field is passed to the read path with ``nullify`` on its eop beat. The read path must discard it.
- A posted BAR0 write with a length error only retires its number and does not reach the registers.
- ``rxp_svc_req.stamp`` carries ``peer_pnum_next`` at hand-off for reads and writes.
- A change of the other side's bus master enable reaches the routing stage one cycle later.
