gva_svc
=======

The register service answers the BAR0 accesses of one side. It holds the doorbells, messages, link events, interrupt vectors, first-error log and event counters of its side, and it makes the completions of register reads and the interrupt requests of its side. One instance runs per side, with ``SIDE_IS_HOST`` set on side H. The instance of side E also holds the enclave-only controls and the 16 scratchpads that both sides share.

.. list-table:: Submodules
   :header-rows: 1

   * - Module
     - Role
   * - ``gva_svc``
     - request stage, table accesses, read completions
   * - ``gva_svc_regs``
     - doorbells, messages, link events, vectors, first-error log, scratchpads
   * - ``gva_svc_counters``
     - the 16 event counters, and side E's view of side H's counters
   * - ``gva_svc_ctrl``
     - translation settings of both sides, ``TIME_BASE``, the microsecond tick and ``CPL_TIMEOUT``
   * - ``gva_svc_irq``
     - merged interrupt requests per source, stamps and the request register
   * - ``gva_svc_sec``
     - forwarding of the sealed-path registers to ``gva_keys`` and ``gva_seal``, side E only
   * - ``gva_svc_gated_reg``
     - a register bank clocked through ``gva_clock_gate``
   * - ``gva_svc_pkg``
     - register offsets, reset values and the types of the cross-side signals

Register accesses
-----------------

A request from the parser is taken into the request stage when the stage is empty or finishes in that cycle. The stage handles one DW per cycle, so a 2 DW access takes two steps at consecutive addresses with the first and the last byte enables. A write takes effect in its step. A read step adds the register value to the completion, and the last step of a read loads the completion register when it is free. An access to a plain register therefore takes one cycle per DW, and accesses that follow each other are taken without a gap.

The completion carries status SC, the requester ID, tag, TC and attributes of the request, the own bus/device/function number as completer ID, the length of the request and the byte count and lower address that PCIe gives for a 1 or 2 DW memory read. DW0 of the data is in bits 31:0 and DW1 in bits 63:32. The stamp is ``peer_pnum_next`` in the cycle the completion is made, so the completion leaves after every posted write toward this side that entered before it.

Accesses to the LUT and requester tables go to the table port of the translation unit that owns the table. The request stage waits while a table access is open. A read is answered by the table's response. A write with all byte enables set is sent at once. A write with only some byte enables set reads the word first, merges the written bytes and then writes the word, because the table port carries no byte enables. A write with no byte enable set does nothing.

.. list-table:: Table routing
   :header-rows: 1

   * - Offsets
     - Side E
     - Side H
   * - 0x1000 to 0x13FF, 0x1800 to 0x187F
     - table port of xlate(E)
     - read as zero, writes ignored
   * - 0x1400 to 0x17FF, 0x1880 to 0x18FF
     - table port of xlate(H)
     - view port of xlate(H), writes ignored

Word 3 of each 16-byte segment entry is not a table word. It reads as zero without a table access.

Sealed-path registers
---------------------

The sealed-path registers are held by ``gva_keys`` and ``gva_seal``, and side E forwards each step of an access to them as one request on ``svc_sec_valid``. The request (``gva_sec_req_t``) carries the write bit, the DW address, the byte enables and the write data of the step, and it stays on ``svc_sec_req`` until the response. The request stage then waits for exactly one response, on ``keys_svc_rsp_valid`` or ``seal_svc_rsp_valid``, before the step completes. A read takes the response data into the completion, and a write only continues. Because the next step waits for the response, a register read completes after every earlier write of its side has taken effect, whichever block holds the register. A 2 DW access makes two requests, and a second DW past the end of a range is handled locally.

.. list-table:: Forwarded ranges
   :header-rows: 1

   * - Offsets
     - Owner
   * - 0x640 to 0x69F, 0x2000 to 0x27FF
     - ``gva_keys``
   * - 0x6A0 to 0x6FF, 0x2800 to 0x2FFF
     - ``gva_seal``

The owner answers with a one-cycle pulse, in the request cycle or any later cycle. A write with no byte enable set is not forwarded. Side H forwards nothing, reads zero in these ranges and ignores its writes there. The offsets 0x700 to 0x7FF are not forwarded and read as zero.

Side effects on the other side
------------------------------

The doorbell ring, message writes and side H's scratchpad writes leave the request stage in the step that makes them, and the other instance takes them at the next clock edge. A read of the other side that is taken one cycle later therefore sees the effect.

.. list-table:: Cross-side signals
   :header-rows: 1

   * - Signal
     - Content
   * - ``svc_peer_doorbell_ring``
     - bits to set in the other side's ``DOORBELL_STATUS``, one cycle
   * - ``svc_peer_message_write``
     - valid, message index, byte enables and data of a ``MESSAGE_OUT`` write
   * - ``svc_peer_scratchpad_write``
     - valid, index, byte enables and data of a scratchpad write by side H
   * - ``svc_peer_scratchpads``
     - the 16 scratchpads, driven by side E
   * - ``svc_peer_counters``
     - the 16 counters, read by side E at 0x300
   * - ``peer_svc_host_cfg``
     - side H's translation settings, read by side H at 0x500

When both sides write one scratchpad in the same cycle, side H's bytes are applied first and side E's bytes over them, so side E wins every byte that both write.

Status bits and interrupts
--------------------------

Every status register (``DOORBELL_STATUS``, ``MESSAGE_STATUS``, ``LINK_EVENT``) is updated as ``(status & ~cleared) | set``, so an event in the same cycle as a clear leaves its bit set. An interrupt source is raised when an event sets a bit that is not masked, and when a write clears a mask bit whose status bit is set. A ring of a doorbell that is already set raises the interrupt again.

The link event bits follow a register of the other side's ``link_up``. The register resets to 0, so a link that is up when reset ends sets ``LINK_EVENT[1]``, which is masked at reset.

Side E has a fifth status register, ``SEAL_EVENT``, which is set by the one-cycle pulses on ``sec_svc_events`` (the OR of the events of ``gva_keys`` and ``gva_seal``) and follows the same rules. Its mask ``SEAL_EVENT_MASK`` resets to 0x1F and its vector ``VECTOR_SEAL`` to 4. On side H these three registers read as zero, ignore writes, and the events input is ignored.

.. list-table:: ``SEAL_EVENT`` bits
   :header-rows: 1

   * - Bit
     - Event
   * - 0
     - a key write was refused
   * - 1
     - a sealed write was dropped for no key
   * - 2
     - a sealed write was dropped at the exhaustion limit
   * - 3
     - a sealed write was dropped for quarantine
   * - 4
     - a context entered quarantine

Each of the five sources (doorbell 0, message 1, link 2, error 3, seal 4) has a pending bit and a stamp. A raise sets the pending bit and takes the current ``peer_pnum_next`` as stamp, so a request that merges several raises is ordered after the newest event. A round-robin pick, which wraps after source 4, loads the pending request into the output register with the source's current vector and clears the pending bit. The output register holds its request until tx_order takes it, and a raise while a request of that source is in the output register makes a new pending request.

First-error log
---------------

The log takes the header and event number of the first error while it is empty. When the parser and the read path report an error in the same cycle, the parser's error is logged, because RX decode comes before completion matching. Writing 1 to bit 31 of ``FIRST_ERROR`` empties the log, and an error in the same cycle is logged in its place. While the log is empty, ``FIRST_ERROR`` and ``FIRST_ERROR_HEADER`` read as zero.

Counters
--------

Each counter adds the number of units that pulse its event in a cycle (up to 5) and saturates at 0xFFFF_FFFF. A write with any byte enable set clears the counter, and an event in the same cycle is counted after the clear.

.. list-table:: Event inputs
   :header-rows: 1

   * - Port
     - Side E
     - Side H
   * - ``rxp_svc_events``
     - rx_parse(E)
     - rx_parse(H)
   * - ``seal_svc_events``
     - outbound posted stage
     - inbound posted stage
   * - ``txo_svc_events``
     - tx_order(H)
     - tx_order(E)
   * - ``npt_svc_requester_events``
     - outbound read path
     - inbound read path
   * - ``npt_svc_completer_events``
     - inbound read path
     - outbound read path
   * - ``npt_svc_error``
     - inbound read path
     - outbound read path

Enclave-only controls
---------------------

The translation settings of both sides are reset flops in ``gva_svc_ctrl`` and drive ``svc_xlt_enclave_cfg`` and ``svc_xlt_host_cfg``. The metadata base and size exist in side E's block only, and the same offsets read as zero in side H's block. Window sizes are stored as written.

``CPL_TIMEOUT`` is clamped to 50 to 50,000 when it is written, so the register reads back the value in use. The tick counter counts clock cycles from 0 and pulses ``svc_npt_tick_us`` for one cycle when the count reaches ``TIME_BASE``, which gives one tick every ``TIME_BASE`` cycles. A ``TIME_BASE`` of 0 or 1 gives a tick every cycle.

Clock gating
------------

ASAP7 flops have no enable, so a bank that holds its value most of the time is clocked through ``gva_clock_gate`` instead of feeding its output back through a mux. The gated banks are the counters, the scratchpad and message bytes, the doorbell status and mask, the first-error entry, the translation settings of each side, the request register and the completion register. The wrapper latches the enable while ``clk`` is low and holds it while ``clk`` is high, so a change of the enable within the cycle cannot cut or add a clock pulse, and the enable only has to meet setup to the rising edge like a flop input. In simulation the gated clock is made by continuous assignments, so the gated flops sample their inputs in the same time step as the flops on ``clk``, before any of them is updated. The gated flops keep their asynchronous reset, so reset does not depend on the clock. ``test_enable`` is tied low until scan is added. Small control flops (status bits that change often, the request stage state and the interrupt state) keep a plain enable.

Checks
------

The checker ``gva_svc_sva`` is bound to every instance. It asserts that the request, completion, interrupt and table outputs are low in reset, that every offer is held stable until it is taken, that at most one table port is used at a time, that the view port only reads, and that a completion is SC with a byte count from 1 to 8. For the sealed-path port it asserts that a request is in a forwarded range, that no second request is made while one waits, that every response answers a waiting request, that the request is held until its response, and that side H never forwards.

The testbench ``tb_gva_svc`` connects both instances as the top does, with a model of both translation tables. It checks reset values, completion fields, doorbells, messages, scratchpad collisions, counters (same-cycle events, clear with an event, saturation), the first-error log, link events, the controls, the tick period and the table ports, with random backpressure on the completion, interrupt and table ports. A responder model of its own answers the sealed-path requests of side E after 1 to 8 cycles, and for part of the random accesses in the request cycle. The testbench checks the forwarded requests field by field, 2 DW accesses, the range edges, reads behind forwarded writes, side H's view of the sealed-path offsets, the ``SEAL_EVENT`` bits, mask, vector, merging and collision with a clear, and all five interrupt sources pending at once.
