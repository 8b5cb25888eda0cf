gva_ghash
=========

gva_ghash holds the bridge's single GF(2^128) multiplier and the GHASH state of its three
clients. The multiplier takes one block per cycle in the GCM bit order and polynomial
(x^128 + x^7 + x^2 + x + 1). Stage 1 forms the three 64x64 Karatsuba products, each built
from four further Karatsuba levels down to 4-bit leaves. Stage 2 combines them, reduces the
255-bit product and writes the client's accumulator. A tag leaves two cycles after the block
that ends its record.

The clients are the outbound stage (``out``), the inbound-record verifier (``inb``) and the
sealed-read verifier (``rd``). Each owns two accumulators, so no client waits on state held
by another.

Ports
-----

The types are in ``gva_ghash_pkg``. Every block input is a valid/ready pair. Ready depends on
valid and on the arbitration of the same cycle. H, H squared and the restore value are read in
the cycle a block is taken. E(K,J0) and the expected tag are read only with a block that has
``last`` set.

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
   * - ``out_ghash_blk_valid``, ``ghash_out_blk_ready``
     - in, out
     - logic
     - outbound block handshake
   * - ``out_ghash_blk``
     - in
     - ``gva_ghash_out_blk_t``
     - ``data``, ``first``, ``last``, ``pause``, ``resume``
   * - ``out_ghash_key``
     - in
     - ``gva_ghash_key_t``
     - ``h`` and ``h_squared`` of the record
   * - ``out_ghash_ekj0``
     - in
     - 128 bits
     - E(K,J0), read with the last block
   * - ``out_ghash_restore_state``
     - in
     - 128 bits
     - partial GHASH, read with a block that has ``first`` and ``resume``
   * - ``ghash_out_tag_valid``, ``ghash_out_tag``
     - out
     - logic, 128 bits
     - GHASH xor E(K,J0) of the finished record
   * - ``ghash_out_save_valid``, ``ghash_out_save_state``
     - out
     - logic, 128 bits
     - partial GHASH after a ``pause`` block
   * - ``inb_ghash_blk_valid``, ``ghash_inb_blk_ready``, ``inb_ghash_blk``
     - in, out, in
     - ``gva_ghash_blk_t``
     - inbound verifier block (``data``, ``first``, ``last``)
   * - ``inb_ghash_key``, ``inb_ghash_ekj0``, ``inb_ghash_expected_tag``
     - in
     - as above
     - hash key, E(K,J0) and the tag from the metadata
   * - ``ghash_inb_result_valid``, ``ghash_inb_result``
     - out
     - ``gva_ghash_result_t``
     - ``tag`` and ``match``
   * - ``rd_ghash_blk_valid``, ``ghash_rd_blk_ready``, ``rd_ghash_blk``
     - in, out, in
     - ``gva_ghash_out_blk_t``
     - sealed-read verifier block, with ``pause`` and ``resume`` as for ``out``
   * - ``rd_ghash_key``, ``rd_ghash_ekj0``, ``rd_ghash_expected_tag``
     - in
     - as ``inb``
     - hash key, E(K,J0) and expected tag
   * - ``rd_ghash_restore_state``
     - in
     - 128 bits
     - partial GHASH, read with a block that has ``first`` and ``resume``
   * - ``ghash_rd_result_valid``, ``ghash_rd_result``
     - out
     - ``gva_ghash_result_t``
     - ``tag`` and ``match``
   * - ``ghash_rd_save_valid``, ``ghash_rd_save_state``
     - out
     - logic, 128 bits
     - partial GHASH after a ``pause`` block

``first`` clears the client's accumulators, or for the outbound and sealed-read clients with
``resume`` also set, loads the client's restore state. ``last`` marks the length block. The result and save outputs
of all clients share one register, so their data is only valid in the cycle that their valid
is asserted. They have no ready and must be taken in that cycle.

Scheduling
----------

The outbound client forms one direction and the two verifiers the other. When both directions
have a block, the grant alternates between them. A direction with no block gives its slot to
the other, so a lone client is granted every cycle. Within the inbound direction the sealed-read
verifier is served first whenever it has a block.

The parameter ``KaratsubaLevels`` (default 4) sets the depth of the Karatsuba split inside each
64x64 product. It trades area against the stage-1 path and has no effect on behaviour.

Chain algebra
-------------

For blocks X1 to Xn GHASH is Y = X1·H^n xor X2·H^(n-1) xor ... xor Xn·H. Each client keeps two
chains, A0 and A1, and the running value Y is held in one of two forms:

* sum form, Y = A0 xor A1 (after reset, after ``last`` and after ``pause``);
* lagged form, Y = Ar·H^-1 xor A(not r), where r is the chain written most recently.

Every block except the last multiplies by H squared, and the last multiplies by H. The rules
are:

.. list-table::
   :header-rows: 1

   * - Block
     - Operand
     - Written chain
     - Other chain
     - Next form
   * - ``first``
     - X xor (restore or 0)
     - r
     - cleared
     - lagged, or sum if the block also ends
   * - sum form, not ``first``
     - X xor A0 xor A1
     - r
     - cleared
     - lagged, or sum if the block also ends
   * - lagged form
     - X xor A(not r)
     - not r
     - kept
     - lagged, or sum if the block ends

A block that ends a record or a piece (``last`` or ``pause``) multiplies by H, and the result
is A0 xor A1 once that product is written. In lagged form Y·H = Ar xor (A(not r) xor X)·H, which
is why the block goes to the other chain with H and the two chains then add to the exact
value. The same step with H squared keeps the lagged form.

A block in lagged form reads only the chain written two blocks earlier, which is settled even
when the client is granted every cycle. So the chains need no mode. A client granted every
cycle and one granted every other cycle run the same rules, and a change of grant pattern in
the middle of a record keeps the result exact. The final sum is an xor, so a lone client needs
no extra fold multiply. A block in sum form that is not ``first`` reads both chains, and its
request is held for one cycle while the client's previous block is still in stage 2. This only
happens when an outbound record continues straight after a ``pause`` without a restore.

Save and restore
----------------

A record that the outbound stage receives over several TLPs is hashed piece by piece. The
last block of each piece but the final one is marked ``pause``. Two cycles after it is taken,
``ghash_out_save_valid`` is asserted with the standard partial GHASH of all blocks so far,
without E(K,J0). You store that value in the record table. The first block of the next piece
is marked ``first`` and ``resume``, and you drive the stored value on
``out_ghash_restore_state`` in that cycle. Pieces of other records can run in between. A
block that has both ``pause`` and ``last`` set counts as ``last``.

The sealed-read client has the same save and restore on its own ports. The sealed-read verifier
leaves ``pause`` off a line only when the next line of the same record is already waiting, so
the lines of one record run in the lagged form at one per granted slot, and it marks every other
block ``pause``. Lines of different records can therefore follow each other in any order, and a
record that waits for its next line holds no state in the client.

Tag compare
-----------

For the verifiers the engine xors the final sum with E(K,J0), compares all 128 bits with the
expected tag in one step, and registers ``tag`` and ``match`` together. The timing of a record
does not depend on its data or on whether its tag matches.

Reset
-----

While ``rst_n`` is low no ready is asserted and no result or save valid is asserted. Ready
stays low until the first clock edge after release, so a block held valid across reset is
taken at the second edge. The accumulators themselves are not reset. Their live bits are, and
every record must begin with ``first``.

Performance
-----------

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - latency, last block taken to result valid
     - 2 cycles
   * - one client alone, blocks per cycle
     - 1.000 (1,152 blocks in 1,152 cycles)
   * - two directions, blocks per cycle each
     - 0.500, strictly alternating
   * - 18-block record, first block to result, alone
     - 19 cycles, pass and fail alike
   * - 18-block record, first block to result, outbound busy
     - 36 cycles, pass and fail alike
   * - cells (ASAP7 RVT, slow corner)
     - 17,685, of which 1,559 are flip-flops
   * - timing at 1,876 ps
     - met with 29 ps to spare, 375 ps input and output delays

The cycle figures are printed by the unit testbench (``make test``). The cells and timing come
from ``make synth``, which synthesizes ``rtl/ghash/gva_ghash.f`` and the common wrappers against
the ASAP7 slow-corner RVT libraries with a clock of 1,876 ps on ``clk`` and 375 ps delays on every
other port. To synthesize this unit alone, run from the repository root::

   bash tools/synth.sh build/synth "gva_ghash rtl/ghash/gva_ghash.f"

The synthesizer met the clock at the smallest area it found, so the slack is small by design.
The worst path runs from a client's block input through the grant and the operand select to a
stage-1 product bit. A ``KaratsubaLevels`` of 3 or 5 costs some 400 to 600 cells more than the
default of 4.

The accumulators are the largest flop groups, 256 flops per client. ASAP7 flops have no enable,
so each chain is clocked through ``gva_clock_gate`` and loads only when its client's product is
written, which removes a hold mux from every accumulator bit. The other wide registers (the
products, E(K,J0), the expected tag and the result) load every cycle and need no gate.

.. list-table::
   :header-rows: 1

   * - Build
     - Cells
     - Flip-flops
     - Slack
   * - accumulators with hold muxes
     - 18,717
     - 1,559
     - +22 ps
   * - accumulators on gated clocks
     - 17,685
     - 1,559
     - +29 ps

Both rows were measured with the command above on the same synthesis version. The plan budget
is 18,500 cells.

The operands are selected by the grant without a zero default. An idle cycle therefore
multiplies the operands of a client that was not granted, and the product registers load that
value. Nothing reads it, because the write, the result and the save are all qualified by the
stage-1 valid bit, and a zero default would cost a gate in front of each of the 381 product
registers.

Verification
------------

The unit testbench ``tb_gva_ghash`` checks every result against a bit-serial GF(2^128) model of
its own and against the AES-GCM vectors in ``dv/tests/cases/gcm_records.hex``. It takes
``+seed=N`` (default 1) and ``+vectors=FILE``. It covers each client alone, both directions
together, the sealed-read priority, grant changes in mid-record, random records of 1 to 24
blocks with random gaps on all three clients, split outbound records of 1 to 4 pieces,
sealed-read records of four open records interleaved block by block with a save after every
block, tag pass and fail timing, and reset in mid-stream. It ends with a line of passed and failed tests
and exits non-zero on a failure. The bound checker ``gva_ghash_sva`` asserts handshake
stability, one grant per cycle, alternation, sealed-read priority, accumulator ownership,
the two-cycle result and a save two cycles after every ``pause`` block.

With Verilator, from the repository root and with ``BUILD`` set to a folder outside it::

   verilator --binary --timing --assert -f dv/unit/ghash/tb.f --top-module tb_gva_ghash -Mdir $BUILD/ghash
   $BUILD/ghash/Vtb_gva_ghash +seed=1
