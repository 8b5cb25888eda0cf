gva_rx_parse
============

The RX parser takes TLPs from one controller, decodes and checks their headers, numbers posted TLPs, and routes every TLP to its destination after translation. One instance runs per side, with ``SIDE_IS_HOST`` set on side H. It is made of three submodules:

.. list-table::
   :header-rows: 1

   * - Module
     - Role
   * - ``gva_rx_decode``
     - header decode, malformed and unsupported checks, BAR to window map, posted numbering, beat framing, posted credit release
   * - ``gva_rx_route``
     - verdict to route, markers, register accesses, UR completions, completion headers, events and the first-error log
   * - ``gva_rx_np_queue``
     - the NP ingress queue of 16 requests, with NPH release as a request leaves

Operation
---------

A beat is taken from RX into the decode register and sent to the translation unit. The beat returns two cycles later and is registered once more in the routing stage, so the parser adds 2 cycles to the first beat of a TLP and the path through parser and translation takes 4 cycles. Every stage holds on backpressure and passes one beat per cycle, so back-to-back 256-byte writes leave without a bubble.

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
     - UR completion at eop, event and error log
   * - Cpl or CplD
     - completion stream, every beat, stamped with the own counter taken at entry

The bus master enable of the other side is checked in the routing stage, after the translation unit's checks, which keeps the precedence of the verdict table.

Credits
-------

PH and PD are released one cycle after the eop beat of a posted TLP is taken from RX, with PD equal to the length field in 4-DW units. NPH is released when a request leaves the NP queue and when a UR completion or a register read is handed on. NPD is released with the UR of a request that carries data. Both releases can fall in one cycle, so ``nph_count`` can be 2. The NP queue never fills while the controller advertises at most 16 NPH credits, so posted TLPs are never held behind a read.

The queue keeps its descriptors in a ``fakeregfile_64x64`` register file behind ``gva_ram_1r1w`` and uses the RAM's read register as its output stage.

Registers
---------

The wide beat, header and descriptor registers are clocked through ``gva_clock_gate``, because an ASAP7 flop has no enable.

The decode stage registers the beat and, with the sop beat, only the kind, BAR, window, verdict and stamp. The header fields of ``rxp_xlt_desc`` are taken from the registered beat, so they are valid with the sop beat only, which is the only beat whose descriptor the translation unit reads. In the same way ``rxp_cpl_desc`` is taken from the sop beat in the completion output register, and only its stamp is registered.

A register request carries its write data straight from the two collection registers. A data beat of a register write therefore waits until the request before it has been taken, which costs at most one cycle and only when two register writes follow each other closely.

The routing stage keeps only the raw header of the TLP in progress. It reads the descriptor straight from the translation unit, which holds it for every beat of a TLP. The header held for the TLP in progress is also the header of the error log, since it still names that TLP in the cycle after its eop, when ``rxp_svc_error.valid`` is pulsed. Between pulses the log header follows the TLP in progress.

Length errors
-------------

The decode stage counts beats from the length field and the first payload lane. When eop comes early, that beat is marked ``nullify``. When the TLP runs past its last expected beat, that beat is sent with eop and ``nullify`` set and the rest of the TLP is discarded. A forwarded posted write or a completion therefore leaves with ``nullify`` on its eop beat, and the TLP is counted as ``MALFORMED``. A read is sent as a single beat, so a read with extra beats gets a UR.

UR completions
--------------

A UR completion carries the requester ID, tag, TC and attributes of the request, with status UR and no data. For a memory read the byte count is that of the whole request and the lower address is address bits 6:2 with bits 1:0 taken from the first byte enable. For I/O and configuration requests the byte count is 4, and for other requests it is the length in bytes. The stamp is ``peer_pnum_next`` when the completion is made, and the completer ID is left zero for tx_order to fill.

Decisions
---------

These points are not fixed by the specification:

- A TLP with a reserved Fmt/Type is handled as posted. It is numbered, dropped and counted as ``MALFORMED``, and its PH and PD credits are released. No completion is sent, since the requester cannot be trusted.
- A CplLk or CplDLk is dropped in the parser and counted as ``UNEXPECTED_CPL``, since the bridge never forwards a locked read.
- A completion whose payload does not match its length field is passed to the read path with ``nullify`` on its eop beat. The read path must discard it.
- A posted BAR0 write with a length error only retires its number and does not reach the registers.
- ``rxp_svc_req.stamp`` carries ``peer_pnum_next`` at hand-off for reads and writes.
