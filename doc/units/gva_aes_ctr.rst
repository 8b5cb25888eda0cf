gva_aes_ctr
===========

gva_aes_ctr is the bridge's single AES-256 forward cipher. It takes one 128-bit block per cycle
and returns E(K, block) a fixed 16 cycles later. Each of the 14 rounds fills one pipeline stage,
and the AES-256 key schedule runs beside the data, one expansion step per stage. Every block
carries its own key, so the context and key slot can change on every cycle. There is no inverse
cipher, because counter mode and GHASH need only the forward direction.

The S-boxes use the depth-16 gate circuit of Boyar and Peralta ("A depth-16 circuit for the AES
S-box"), with 34 AND and 94 XOR or XNOR gates. Its middle inverts in GF(2^4) through a tower
basis, and the affine constant is folded into the XNOR gates of the output layer. The engine
holds 276 S-boxes: 224 in the data rounds and 52 in the 13 key-expansion steps.

Ports
-----

The request and response types are in ``gva_aes_pkg``. Each request is a valid/ready pair, and
ready depends on the valids of the other two requests in the same cycle. A client that raises
valid must hold it and the request unchanged until ready, also where two sources share one port
(the inbound stage and the sealed-read verifier in ``gva_seal``). A response has a valid
and no ready, so a client must issue only when it has room for the result.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - logic
     - clock, asynchronous active-low reset
   * - ``out_aes_req_valid``, ``aes_out_req_ready``, ``out_aes_req``
     - in, out, in
     - ``aes_req_t``
     - outbound direction request
   * - ``in_aes_req_valid``, ``aes_in_req_ready``, ``in_aes_req``
     - in, out, in
     - ``aes_req_t``
     - inbound direction request
   * - ``kld_aes_req_valid``, ``aes_kld_req_ready``, ``kld_aes_req``
     - in, out, in
     - ``aes_req_t``
     - key-load request (H = E(K, 0))
   * - ``aes_out_rsp_valid``, ``aes_out_rsp``
     - out
     - ``aes_rsp_t``
     - outbound response
   * - ``aes_in_rsp_valid``, ``aes_in_rsp``
     - out
     - ``aes_rsp_t``
     - inbound response
   * - ``aes_kld_rsp_valid``, ``aes_kld_rsp``
     - out
     - ``aes_rsp_t``
     - key-load response
   * - ``aes_keys_rd_valid``, ``aes_keys_rd_context``, ``aes_keys_rd_slot``
     - out
     - logic
     - key store read, issued in the cycle a request is accepted
   * - ``keys_aes_rd_key``, ``keys_aes_rd_slot_valid``
     - in
     - logic [255:0], logic
     - key and slot-valid bit, one cycle after the read
   * - ``keys_aes_hold``
     - in
     - logic
     - the key store is being written, so neither direction is granted in this cycle

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``aes_req_t.context_id``
     - 4
     - context, below ``NUM_CONTEXTS``
   * - ``aes_req_t.slot``
     - 1
     - key slot of the context
   * - ``aes_req_t.block``
     - 128
     - AES input block (J0, salt, counter and block counter, or zero for H)
   * - ``aes_req_t.tag``
     - 8
     - routing tag, returned unchanged
   * - ``aes_rsp_t.block``
     - 128
     - E(K, block), or zero when the slot was not valid
   * - ``aes_rsp_t.slot_valid``
     - 1
     - slot-valid bit returned by the key read
   * - ``aes_rsp_t.tag``
     - 8
     - the request's tag

Blocks and keys use the GCM byte order, so byte 0 of a block sits in bits 127:120 and byte 0 of
the key in bits 255:248.

``NUM_CONTEXTS`` (16 in the product, 2 in the formal build) sets the width of
``aes_keys_rd_context`` and must lie from 2 to 16. The struct fields are sized in the package,
so the context field is always 4 bits wide and only its low ``$clog2(NUM_CONTEXTS)`` bits are
used. ``TAG_W`` must equal the package's tag width (8). Elaboration stops on any other value.

Operation
---------

A request is accepted in the cycle that its valid and ready are both high. In that cycle the
engine reads the key store with the request's context and slot. The key and slot-valid bit
arrive in the next cycle and join the block, which is XORed with the first round key. Rounds 1
to 14 follow, one per cycle, and the response is registered after round 14. A block accepted in
cycle t returns in cycle t + 16 on the response port of its own client, with the same tag.

The pipeline never stalls. The engine sustains one block per cycle with any mix of contexts,
slots and clients.

Arbitration
-----------

When the outbound and inbound directions both request, they take alternate cycles. A direction
that requests alone gets every cycle.

Key load takes a cycle in which neither direction requests. If both directions stay busy, key
load is granted once it has waited 2 cycles, so a key-load request is accepted no later than
the third cycle of its valid. That cycle is taken from whichever direction held the turn, and
the alternation then carries on where it stopped.

Invalid slots
-------------

The slot-valid bit returned by the key read travels with the block. A response with
``slot_valid`` low carries a zero block, whatever key the store returned, so no key-dependent
value leaves the engine for a slot that is empty or being zeroized. The client decides what
such a block means (the outbound stage nullifies the TLP and the verifiers fail the tag).

Reset
-----

While ``rst_n`` is low no ready, key read or response valid is asserted. Ready returns in the
first cycle after the first clock edge with ``rst_n`` high. Blocks in flight at reset are lost
without a response. Only the valid bits of the pipeline are reset, and the data registers carry
no enable.

Performance
-----------

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - latency, accept to response valid
     - 16 cycles
   * - one direction alone, blocks per cycle
     - 1.000 (544 blocks in 544 cycles)
   * - both directions, blocks per cycle each
     - 0.500 (501 and 500 in 1,000 cycles)
   * - key-load wait, both directions saturated
     - at most 2 cycles
   * - cells (ASAP7 RVT, slow corner), built against 1,876 ps
     - 43,406, of which 5,699 are flip-flops
   * - slack at 1,876 ps, layout estimate
     - +12 ps

The cycle figures are printed by the unit testbench. The cells and slack come from synthesis of
``rtl/aes/gva_aes_ctr.f`` against the ASAP7 slow-corner RVT libraries with a clock of 1,876 ps
on ``clk`` and 375 ps delays on every other port. From the repository root::

   bash tools/synth.sh build/synth "gva_aes_ctr rtl/aes/gva_aes_ctr.f"

The slack is the synthesizer's estimate of the layout, and it is small because the synthesizer
trades spare time for area. Its timing report with wire loads taken from the area is more
pessimistic for this engine, so you should check the engine with that report before layout and,
if it fails, synthesize against a target some 15% below the bridge clock. The worst path is one
data round, from a stage register through the S-box, MixColumns and AddRoundKey to the next
stage register.

The flip-flops have only an inverted output. Fields that are copied unchanged from stage to
stage (the previous round key, the tag, the slot-valid bit and the client) and the response
register are therefore stored in alternating polarity, which removes an inverter per copied
bit. The polarity is internal and no port sees it.

Verification
------------

The unit testbench ``tb_gva_aes_ctr`` first checks the S-box circuit on all 256 inputs
against the table of FIPS-197, section 5.1.1. It then checks every response against the AES-GCM vectors in
``dv/tests/cases/gcm_records.hex``. For each vector it knows 18 input and output pairs:
zero and H, J0 and E(K, J0), and the 16 keystream blocks, which are the XOR of plaintext and
ciphertext with the block counter i + 2 as input. It models the key store, which returns a
random key for an invalid slot, and checks the block, slot-valid bit, tag and latency of every
response.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - S-box against the table, all 256 inputs
     - one stand-alone S-box, every input
   * - outbound alone, every vector block
     - 544 blocks from 32 vectors at one per cycle
   * - inbound alone, every vector block
     - the other 32 vectors at one per cycle
   * - key load alone
     - H for every slot, one per cycle
   * - both directions, context and slot change every cycle
     - strict alternation, no two successive key reads alike
   * - key load preempts saturated directions
     - the 2-cycle bound is reached and never exceeded
   * - invalid slots with random gaps
     - 40% of slots invalid, random valids on all three ports
   * - random gaps
     - eight phases of random request rates
   * - reset in mid-stream, block in first cycle after
     - no stale response, and a block accepted in the first cycle after reset

It ends with the line ``tb_gva_aes_ctr: N passed, M failed`` and exits non-zero on a failure,
an assertion or the watchdog. The bound checker ``gva_aes_ctr_sva`` asserts quiet ports in
reset, request stability, one grant per cycle, the key read of each grant, alternation, the
key-load bound, the 16-cycle latency with its tag and slot-valid bit, and zero blocks for
invalid slots.

With Verilator, from the repository root::

   verilator --binary --timing --assert -Wall -Wno-BLKSEQ -Wno-TICKCOUNT -Wno-SYNCASYNCNET \
     -Wno-UNUSEDSIGNAL -f dv/unit/aes/tb.f --top-module tb_gva_aes_ctr -Mdir build/aes
   build/aes/Vtb_gva_aes_ctr

The waivers cover the testbench only. The monitor uses blocking assignments on purpose, the
checker's ``$past`` reaches 16 cycles back, the testbench samples ``rst_n`` as data, and some
scratch variables keep bits that are not read.
