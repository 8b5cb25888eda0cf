gva_svc
=======

The register service answers the BAR0 accesses of one side. It holds the doorbells, messages, link events, interrupt vectors, first-error log and event counters of its side, and it makes the completions of register reads and the interrupt requests of its side. One instance runs per side, with ``SIDE_IS_HOST`` set on side H. The instance of side E also holds the enclave-only controls and the 16 scratchpads that both sides share. Event counters, scratchpads, incoming messages and the first-error header are kept in register-file macros behind ``gva_ram_1r1w``, and only the bits that feed logic in every cycle or must be known right after reset are flops.

.. list-table:: Submodules
   :header-rows: 1

   * - Module
     - Role
   * - ``gva_svc``
     - request stage, table accesses
   * - ``gva_svc_cpl``
     - read completions, their queue toward tx_order and the NPH release
   * - ``gva_svc_regs``
     - doorbells, message status, link events, vectors, first-error log with its header register file
   * - ``gva_svc_words``
     - register file of the scratchpads (side E) and the incoming messages, with a port for each side
   * - ``gva_svc_counters``
     - the 16 event counters in a register file, with their update pipeline, and on side E the copy engine's three counters in the same file
   * - ``gva_svc_ctrl``
     - translation settings of both sides, ``TIME_BASE``, the microsecond tick and ``CPL_TIMEOUT``
   * - ``gva_svc_irq``
     - merged interrupt requests per source, stamps and the request register
   * - ``gva_svc_sec``
     - forwarding of the sealed-path registers to ``gva_keys`` and ``gva_seal`` and of the copy engine's registers to ``gva_copy``, side E only
   * - ``gva_svc_gated_reg``
     - a register bank clocked through ``gva_clock_gate``
   * - ``gva_svc_pkg``
     - register offsets, reset values and the types of the cross-side signals

Register accesses
-----------------

A request from the parser is taken into the request stage when the stage is empty or finishes in that cycle. The stage handles one DW per cycle, so a 2 DW access takes two steps at consecutive addresses with the first and the last byte enables. A write takes effect in its step. A read step adds the register value to the completion. The first step of a 2 DW read keeps DW0 in a register, and the last step of a read writes the whole completion into the completion queue. A read step waits only while the queue is full. An access to a flop register therefore takes one cycle per DW, and accesses that follow each other are taken without a gap.

Registers in a register file are answered a cycle or more after the step starts, and the step keeps the answer in its data register until it completes.

.. list-table:: Step length of stored registers
   :header-rows: 1

   * - Registers
     - Step
   * - ``SCRATCHPAD``, ``MESSAGE_IN``, ``MESSAGE_OUT``
     - the word port takes the access, then a read is answered in the next cycle, so a read takes 3 cycles and a write 2 cycles when the port is free
   * - ``FIRST_ERROR_HEADER``
     - 3 cycles
   * - ``COUNTER``, side H's counters at 0x300 and the copy engine's counters
     - 2 to 17 cycles on side H and 2 to 20 cycles on side E, until the update pipeline offers the counter

After reset the stored words are swept to zero for 20 cycles (``NUM_STORED_WORDS``), and ``svc_rxp_ready`` stays low until the sweep ends. A request offered in the first cycle after reset is taken in the 21st cycle.

The completion carries status SC, the requester ID, tag, TC and attributes of the request, the own bus/device/function number as completer ID, the length of the request and the byte count and lower address that PCIe gives for a 1 or 2 DW memory read. DW0 of the data is in bits 31:0 and DW1 in bits 63:32. The stamp is ``peer_pnum_next`` in the cycle the completion is made, so the completion leaves after every posted write toward this side that entered before it.

Completion queue
----------------

tx_order holds a completion until the posted writes that its stamp names have left, and those writes can wait behind a read of the other side. The completion therefore waits in a queue of 16 entries (``CPL_QUEUE_DEPTH``), and the NPH credit of the read is returned only as the completion leaves. A controller that advertises at most 16 NPH credits cannot have more reads outstanding, so the queue never fills, the request stage never waits for it, and register writes and the posted TLPs behind a waiting completion keep moving.

.. list-table:: Completion ports
   :header-rows: 1

   * - Port
     - Direction
     - Content
   * - ``svc_txo_cpl_valid``, ``svc_txo_cpl``, ``txo_svc_cpl_ready``
     - to tx_order
     - the head of the queue, held until tx_order takes it
   * - ``svc_rxp_credit_nph_valid``
     - to the bridge top
     - one NPH, pulsed for one cycle in the cycle after a completion is taken

The bridge adds ``svc_rxp_credit_nph_valid`` to the NPH release of the parser of the same side, because the parser no longer releases NPH for a register read.

The queue is a ``gva_fifo_ram`` with three ``fakeregfile_32x46`` columns. An entry holds the 135 bits that differ between completions (completer ID, requester ID, tag, lower address, length, a 4-bit byte count, TC, attributes, stamp and 64 bits of data), and status and the data flag are added at the output. The RAM's read register is the output stage, so a completion is offered two cycles after the last step of its read, and a full queue drains one completion per cycle.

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

Sealed-path and copy engine registers
-------------------------------------

The sealed-path registers are held by ``gva_keys`` and ``gva_seal``, and the copy engine's registers by ``gva_copy``. Side E forwards each step of an access to them as one request on ``svc_sec_valid``. The request (``gva_sec_req_t``) carries the write bit, the DW address, the byte enables and the write data of the step, and it stays on ``svc_sec_req`` until the response. The request stage then waits for exactly one response, on ``keys_svc_rsp_valid``, ``seal_svc_rsp_valid`` or ``copy_svc_rsp_valid``, before the step completes. A read takes the response data into the completion, and a write only continues. Because the next step waits for the response, a register read completes after every earlier write of its side has taken effect, whichever block holds the register. A 2 DW access makes two requests, and a second DW past the end of a range is handled locally.

.. list-table:: Forwarded ranges
   :header-rows: 1

   * - Offsets
     - Owner
   * - 0x640 to 0x69F, 0x2000 to 0x27FF
     - ``gva_keys``
   * - 0x6A0 to 0x6FF, 0x2800 to 0x2FFF
     - ``gva_seal``
   * - 0x700 to 0x71F, 0x72C to 0x73F
     - ``gva_copy``

The owner answers with a one-cycle pulse, in the request cycle or any later cycle. A write with no byte enable set is not forwarded. Side H forwards nothing, reads zero in these ranges and in 0x720 to 0x72B, and ignores its writes there. The offsets 0x740 to 0x7FF are not forwarded and read as zero.

The copy engine's three counters at 0x720, 0x724 and 0x728 are kept on side E with the event counters (see Counters), so that they follow the same rules. The engine only pulses ``copy_svc_events``.

.. list-table:: Copy engine ports, side E only
   :header-rows: 1

   * - Port
     - Direction
     - Content
   * - ``copy_svc_rsp_valid``, ``copy_svc_rdata``
     - from gva_copy
     - the answer to a forwarded request in the copy range, one-cycle pulse
   * - ``copy_svc_irq``, ``copy_svc_irq_vector``
     - from gva_copy
     - a raise of the copy engine's interrupt source with its vector, one-cycle pulse
   * - ``copy_svc_events``
     - from gva_copy
     - one-cycle pulses of records spilled, records filled and descriptors failed (``copy_events_t``)

The requests to gva_copy use ``svc_sec_valid`` and ``svc_sec_req`` like those to the sealed path, so the port adds no output. Side H's instance ignores these inputs, and the top ties them to zero there.

Side effects on the other side
------------------------------

A doorbell ring leaves the request stage in the step that makes it, and the other instance takes it at the next clock edge. Message writes and side H's scratchpad accesses go to the word port of the other instance (``svc_peer_word``), which takes one access per cycle with valid and ready and answers a read in the next cycle with ``svc_peer_word_rsp_valid``. Because every access to a word passes through the one port of its register file, a read that is taken after a write sees it, whichever side made the write.

.. list-table:: Cross-side signals
   :header-rows: 1

   * - Signal
     - Content
   * - ``svc_peer_doorbell_ring``
     - bits to set in the other side's ``DOORBELL_STATUS``, one cycle
   * - ``svc_peer_word_valid``, ``svc_peer_word``, ``peer_svc_word_ready``
     - a word access to the other instance: write bit, word index, byte enables and data
   * - ``peer_svc_word_rsp_valid``, ``peer_svc_word_rdata``
     - the answer to a word read, one cycle after it was taken
   * - ``svc_peer_counter_view``
     - the counter that the update pipeline offers in this cycle, read by side E at 0x300
   * - ``peer_svc_host_cfg``
     - side H's translation settings, read by side H at 0x500

.. list-table:: Stored words
   :header-rows: 1

   * - Index
     - Word
     - Held by
   * - 0 to 15
     - ``SCRATCHPAD[0..15]``
     - side E, read and written by both sides
   * - 16 to 19
     - ``MESSAGE_IN[0..3]``
     - each side, written by the other side's ``MESSAGE_OUT``

The word port reads the word of the access in the cycle it takes it and writes the merged bytes in the next cycle, so byte writes need no read by the request stage. An access to the word that is being written in that cycle is held back one cycle. When both sides offer an access in the same cycle, side H's is taken first and side E's in the next cycle, so side E wins every byte that both write. While both keep offering, the port alternates between them. The receiving side sets the ``MESSAGE_STATUS`` bit of a message write in the cycle the port takes it.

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

Each of the five sources (doorbell 0, message 1, link 2, error 3, seal 4) has a pending bit and a stamp. Side E has a sixth source, the copy engine (5), which is raised by ``copy_svc_irq`` and takes its vector from ``copy_svc_irq_vector`` in the same cycle. That vector is held in a register of its own, so a request that merges several raises of the copy engine uses the newest vector. A raise sets the pending bit and takes the current ``peer_pnum_next`` as stamp, so a request that merges several raises is ordered after the newest event. tx_order(E) adds the local stamp of the engine's writes when it takes the request. A round-robin pick, which wraps after the last source, loads the pending request into the output register with the source's current vector and clears the pending bit. The output register holds its request until tx_order takes it, and a raise while a request of that source is in the output register makes a new pending request.

First-error log
---------------

The log takes the header and event number of the first error while it is empty. The 128-bit header is written into a one-entry register file (two ``fakeregfile_64x64`` columns), and the event number and the logged bit are flops. When the parser and the read path report an error in the same cycle, the parser's error is logged, because RX decode comes before completion matching. Writing 1 to bit 31 of ``FIRST_ERROR`` empties the log, and an error in the same cycle is logged in its place. While the log is empty, ``FIRST_ERROR`` and ``FIRST_ERROR_HEADER`` read as zero.

Counters
--------

The stored counts are in a ``fakeregfile_32x46``. Each counter has a pending count of 7 bits in flops, which adds the number of units that pulse its event in a cycle (up to 5). An update pipeline visits one counter per cycle in turn:

.. list-table:: Update pipeline
   :header-rows: 1

   * - Cycle
     - Step
   * - 0
     - read the stored count, take the pending count and clear flag, restart the pending count from this cycle's events
   * - 1
     - add the taken count, saturate at 0xFFFF_FFFF and write back
   * - 2
     - offer the written count plus the pending count on ``counter_view``

Side E keeps the copy engine's three counters behind the event counters, at indexes 16 to 18 of the same register file, and each of them counts one pulse of ``copy_svc_events`` per cycle. Every counter is visited once in 16 cycles on side H and once in 19 cycles on side E, so its pending count never holds more than 95 events and never reaches its limit of 127. A read takes the offered value of its counter, which is the stored count plus every event that has not reached the register file yet, so a read never returns less than an earlier one.

A write with any byte enable set sets the clear flag of the counter and restarts its pending count from the events of that cycle, so an event in the same cycle as the clear is counted after it. The next visit writes the pending count in place of the sum. The clear flags reset to 1, so the first round after reset writes every count from zero, and no separate sweep is needed.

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

ASAP7 flops have no enable, so a bank that holds its value most of the time is clocked through ``gva_clock_gate`` instead of feeding its output back through a mux. The gated banks are the doorbell status and mask, the interrupt vectors, the interrupt stamps and request register, the event number of the first-error log, the translation settings of each side, the request register, DW0 of a 2 DW read, the step data register and the held word access of ``gva_svc_words``. The wrapper latches the enable while ``clk`` is low and holds it while ``clk`` is high, so a change of the enable within the cycle cannot cut or add a clock pulse, and the enable only has to meet setup to the rising edge like a flop input. In simulation the gated clock is made by continuous assignments, so the gated flops sample their inputs in the same time step as the flops on ``clk``, before any of them is updated. The gated flops keep their asynchronous reset, so reset does not depend on the clock. ``test_enable`` is tied low until scan is added. Small control flops (status bits that change often, the request stage state and the interrupt state) keep a plain enable.

Area
----

The table lists the largest flop groups of the register service in the whole-design netlist of ``make synth``, before the counters, scratchpads, messages and error header were moved into register files and after.

.. list-table:: Flop groups, whole design (``make synth``)
   :header-rows: 1

   * - Group
     - Before
     - After
   * - event counters (``u_svc_*.u_counters``)
     - 512 a side
     - 180 a side (pending counts 112, clear flags 16, update pipeline 52)
   * - ``u_svc_enclave.u_regs``
     - 885
     - 118
   * - ``u_svc_enclave.u_ctrl``
     - 407
     - 407
   * - ``u_svc_host.u_regs``
     - 359
     - 104
   * - request and completion registers (``u_req_s1``, ``u_cpl``)
     - 237 a side
     - 237 a side
   * - read data of tables, sealed-path registers and DW0
     - 96 side E, 64 side H
     - 32 a side (``u_step_data``)
   * - word port (``u_words``)
     - none
     - 51 a side
   * - all flops of both instances
     - 3,521
     - 1,806

.. list-table:: Cells (``make synth``)
   :header-rows: 1

   * - Build
     - Before
     - After
   * - ``gva_svc``, side E alone
     - 9,725 cells, 2,249 flops, +7 ps
     - 4,945 cells, 1,140 flops, +22 ps
   * - ``gva_bridge``, whole design
     - 157,697 cells, 28,437 flops
     - 149,635 cells, 26,762 flops, +19 ps

The plan's budget for both instances is 9,000 cells. The synthesis script builds only side E alone, so the figure for both instances is not measured by a make target.

The completion queue replaced the completion register above DW0 (``u_cpl``, 125 bits of RTL) with the queue's pointers and a register file. DW0 of a 2 DW read keeps its 32 flops.

.. list-table:: Completion queue in a register file (``make synth``)
   :header-rows: 1

   * - Build
     - Completion register
     - Completion queue
   * - ``gva_svc``, side E alone
     - 4,898 cells, 1,140 flops, +12 ps
     - 4,819 cells, 1,051 flops, +25 ps

Checks
------

The checker ``gva_svc_sva`` is bound to every instance. It asserts that the request, completion, interrupt and table outputs are low in reset, that every offer is held stable until it is taken, that at most one table port is used at a time, that the view port only reads, and that a completion is SC with a byte count from 1 to 8. It asserts that a read step never waits for room in the completion queue (``a_cpl_queue_room``), and that one NPH is released in the cycle after each completion is taken and at no other time. The checker ``gva_fifo_ram_sva``, bound to every ``gva_fifo_ram``, asserts no push when full and no pop when empty, the count and full flag, that the head is held while it waits and that entries leave in order. It asserts that nothing is taken before the stored words are swept, that a word access to the other instance is held until taken and that every read taken there is answered in the next cycle. The checker ``gva_svc_counters_sva``, bound to ``gva_svc_counters``, asserts that an offered counter value never decreases except when the counter was cleared, and that no pending count reaches its limit. For the sealed-path port it asserts that a request is in a forwarded range, that no second request is made while one waits, that every response answers a waiting request and comes from one owner, that the request is held until its response, that gva_copy answers only requests of its range, and that side H never forwards.

The testbench ``tb_gva_svc`` connects both instances as the top does, with a model of both translation tables. It checks reset values, completion fields, doorbells, messages, scratchpad collisions, counters (same-cycle events, clear with an event, saturation), the first-error log, link events, the controls, the tick period and the table ports, with random backpressure on the completion, interrupt and table ports. A responder model of its own answers the sealed-path requests of side E after 1 to 8 cycles, and for part of the random accesses in the request cycle. The testbench checks the forwarded requests field by field, 2 DW accesses, the range edges, reads behind forwarded writes, side H's view of the sealed-path offsets, the ``SEAL_EVENT`` bits, mask, vector, merging and collision with a clear, and all six interrupt sources of side E pending at once. The responder also answers the copy range on ``copy_svc_rsp_valid``. The testbench checks that reads there return the responder's data, that the copy counters are not forwarded, that side H reads zero in the whole copy range and ignores its copy inputs, the copy interrupt's vector and stamp, merged copy raises taking the newest vector, and the copy counters' clear, clear with an event and saturation. With ``txo_svc_cpl_ready`` held low on both sides, as tx_order holds it while posted writes of the other side wait, the testbench sends 16 reads to each side (1 and 2 DW on side E) until both queues are full, then a register write to each side. It checks that the writes are taken, that no completion and no NPH leaves, and after the release that the completions leave back to back and in order with their data, stamp and completer ID, that 16 NPH are returned on each side and that the writes took effect.

The counter tests keep an independent count of the events of each side. They drive one counter in consecutive cycles with 0 to 5 sources, every source on every counter of both sides, the copy engine's events included, in every cycle for 8,000 cycles and random events for 2,000 more, and compare every counter of both sides, the copy engine's counters and side E's view of side H with the count. Meanwhile a read of one counter follows the previous one after 0 to 17 cycles, so that reads are taken in every step of the update pipeline, and each value must lie between the count when the read was taken and the count at its completion and must not be below the earlier read. Further tests write a scratchpad word from both sides in the same cycle and up to 3 cycles apart with different byte enables and check that no byte is lost, and assert reset while every counter is updating and reads are in flight. After that reset the testbench checks that no request is taken during the 20-cycle sweep, that requests offered in the first cycle after reset are taken in the first cycle after the sweep, and that scratchpads, messages, counters and the log read zero.
