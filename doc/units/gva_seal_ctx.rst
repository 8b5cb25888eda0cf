gva_seal_ctx
============

The context block of ``gva_seal`` holds the seal-side registers of the sealed path, counts the per-context events of the outbound and inbound stages, and quarantines a context after too many tag failures. It answers the register requests that svc(E) forwards for 0x6A0 to 0x6FF and 0x2800 to 0x2FFF, and ignores the requests for the ranges of ``gva_keys``.

.. list-table:: Submodules
   :header-rows: 1

   * - Module
     - Role
   * - ``gva_seal_ctx``
     - register decode, settings, mark restore, quarantine and the response
   * - ``gva_seal_ctx_counts``
     - the counts of one stage, in a register file with a read-modify-write pipeline

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``svc_sec_valid``, ``svc_sec_req``
     - in
     - forwarded register request, one-cycle pulse
   * - ``seal_svc_rsp_valid``, ``seal_svc_rdata``
     - out
     - response, one cycle per owned request
   * - ``ctx_svc_sec_events``
     - out
     - ``quarantine_entered`` pulse; the other bits are driven by the outbound stage
   * - ``out_ctx_event``, ``inb_ctx_event``
     - in
     - per-context events of the outbound and inbound stages, at most one each per cycle
   * - ``rd_ctx_event``, ``ctx_rd_event_ready``
     - in, out
     - per-context event of the sealed-read verifier; ready is low while the inbound stage reports an event
   * - ``ctx_quarantined``
     - out
     - one bit per context, to both stages
   * - ``ctx_hold_timeout_us``
     - out
     - ``HOLD_TIMEOUT``
   * - ``inb_ctx_free_buffers``
     - in
     - free hold buffers, read as ``HOLD_STATUS``
   * - ``ctx_inb_mark_valid``, ``ctx_inb_mark_context``, ``ctx_inb_mark``
     - out
     - mark restore, one cycle; the inbound stage applies it only when it raises the mark
   * - ``ctx_inb_read_context``
     - out
     - context whose mark is read back
   * - ``inb_ctx_read_mark``, ``inb_ctx_read_seen``
     - in
     - mark and seen bit of that context, valid one cycle after the context
   * - ``inb_ctx_read_fresh``
     - in
     - low when the mark read missed a write of the context in the same cycle, for one cycle at most

Register access
---------------

An owned request is taken into a request register, which is clock gated because it loads once per request. Its write takes effect in the next cycle, and the response follows 3 cycles after the request for a write or a global register and 4 or 5 cycles after it for a per-context read. Only one request is open at a time, which svc(E) guarantees. A write with no byte enable set has no effect, and a write to a counter with any byte enable set clears it.

.. list-table:: Registers
   :header-rows: 1

   * - Offset
     - Register
     - Held in
   * - 0x6A0
     - ``HOLD_TIMEOUT``
     - flops, reset 1,000
   * - 0x6A4
     - ``QUARANTINE_THRESHOLD``
     - flops, reset 16
   * - 0x6A8
     - ``QUARANTINE_STATUS``
     - flops, reset 0
   * - 0x6AC
     - ``HOLD_STATUS``
     - ``inb_ctx_free_buffers``
   * - +0x00, +0x04
     - ``CTX_REPLAY_MARK_LO``, ``_HI``
     - inbound stage, with one low half held here
   * - +0x08
     - ``CTX_REPLAY_STATUS``
     - inbound stage
   * - +0x10 to +0x1C
     - ``CTX_DROP_COUNT``, ``CTX_TAG_FAIL_COUNT``, ``CTX_REPLAY_COUNT``, ``CTX_QUARANTINE_FAILS``
     - register files

A write of ``CTX_REPLAY_MARK_LO`` stores its enabled bytes in one low-half register that all contexts share. A write of ``CTX_REPLAY_MARK_HI`` sends the held low half and the written high half, with bytes that are not enabled taken as zero, to the inbound stage for the context of the written block. You should therefore write the two halves of one context back to back. The blocks of contexts from ``NUM_CONTEXTS`` to 31 (0x2C00 to 0x2FFF in the product, 0x2880 to 0x2FFF at the formal sizes) are owned here at every size, read as zero and ignore writes.

Counters
--------

Each stage has its own count pipeline, because both stages can report an event in the same cycle. The sealed-read verifier's tag failures and quarantine drops go into the inbound pipeline in the cycles that the inbound stage leaves free, so both kinds of failure count toward one quarantine. The verifier queues its events until then. The inbound words hold the drop, tag-fail and replay counts (16 bits each) and the quarantine fails (8 bits) in a ``fakeregfile_64x64``. The outbound words hold the drop count in a ``fakeregfile_32x46``. ``CTX_DROP_COUNT`` reads the saturated sum of both drop counts, which equals one saturating count of every drop, and a clear clears both.

An event reads its context's word in the cycle it arrives and writes the updated word in the next cycle. An event of the context that is being written in that cycle is added to that write instead of reading the word again. One context is therefore never written in two consecutive cycles, and no value has to be forwarded from a later stage.

A per-context read waits in its read step while ``inb_ctx_read_fresh`` is low, because the inbound stage's mark read then missed a write of that context. The next read is fresh, so such a read takes one cycle more.

A register read uses a second copy of each register file, which takes the same writes, so that it never waits behind events. When the context is written in the read cycle, the read is made again in the next cycle, which cannot write that context.

A clear does not touch the register file. It sets a stale bit of the field and context, and a stale field reads as zero until the next write of the context stores the updated word. Every stale bit is set by reset, so the contents of the register files after reset are never used. An event in the cycle of a clear is counted after the clear, so the counter reads 1. The same mechanism clears the quarantine fails of every released context at once.

Quarantine
----------

A tag failure increments the context's quarantine fails, saturating at 255. When the new value reaches a nonzero ``QUARANTINE_THRESHOLD`` and the context is not quarantined, its bit in ``ctx_quarantined`` sets in the next cycle, together with a one-cycle ``quarantine_entered`` pulse. The threshold is compared only on a failure, so a lower threshold takes effect at the next failure. Writing 1 to bit c of ``QUARANTINE_STATUS`` releases context c and clears its fails. A failure in the cycle of the release is counted after it, toward the next quarantine.

Checks
------

The checker ``gva_seal_ctx_sva`` is bound to the block. It asserts that every owned request is answered exactly once within 8 cycles, and assumes that a stale mark read is followed by a fresh one, that no second request arrives while one is open, that the mark restore and the response are one-cycle pulses, that only ``quarantine_entered`` is driven, that a context enters quarantine with the event, and that the outbound stage reports drops only. ``gva_seal_ctx_counts_sva`` is bound to each count pipeline. It asserts that no context is written in two consecutive cycles, that a register read needs at most one retry, and that a field grows by at most two, never wraps, and restarts from zero on a clear.

The testbench ``tb_gva_seal_ctx`` drives random events of both stages, with back-to-back events of one context, and compares every count with a model of its own after each round. The model applies a register write in the cycle after the request. The testbench also checks reads during traffic, clears in the cycle of an event, the quarantine (threshold, release, release with a failure, threshold 0), saturation, the mark restore against a model of the inbound stage, and the timing of every response. The model gives a stale mark read with a wrong word in one cycle of four at random, and a test restores and reads back 48 random marks, so that the read step has to wait. A test writes all ones to every word of every absent context's block and reads it back, and checks that each access is answered in time with zero and that no count, mark or setting changes. The testbench takes ``NUM_CONTEXTS`` and ``NUM_HOLD_BUFFERS``, folds the fixed contexts of its directed tests into those that exist, and runs at the product sizes (``seal_ctx``) and at 2 contexts and 2 hold buffers (``seal_ctx_formal``).

The response data register loads in every cycle, because svc(E) reads it only with ``seal_svc_rsp_valid``. The block and ``gva_seal_ctx_counts`` take the parameter ``NUM_CONTEXTS``, which sets the stale bits, the table depths, the quarantine mask and the context index width. The block also takes ``NUM_HOLD_BUFFERS``, which sets the width of ``inb_ctx_free_buffers``.

Synthesis of the block at the slow corner gives 1,619 cells without the four register files, with 198 ps of slack. That figure predates the request clock gate and was not measured again. Its largest flip-flop groups are the stale bits of the inbound counts (64), the request (49, now clock gated), the response data (32, now without a hold multiplexer) and the held low half of a mark (32).

The groups were the same before and after the wait for a fresh mark read, which took the block from 1,520 to 1,533 cells (``bash tools/synth.sh build/synth "gva_seal_ctx rtl/np_track/gva_read_pkg.sv rtl/aes/gva_aes_ctr.f rtl/ghash/gva_ghash.f rtl/seal/gva_seal.f"``). The stale bits stay in flops because both the count update and the register read look them up in one cycle, and a quarantine release clears the fails of several contexts at once.
