// gva_ghash on a clock that toggles at every solver step, for equivalence proofs

// The GHASH clients write their chains on latch-gated clocks, so a proof models every clock with
// clk2fflogic. With the clock as a free input, the solver could hold it still and keep any
// unreachable state for as long as an induction window lasts. Here the clock toggles at every
// step instead, as in the formal harnesses (dv/formal/gva_formal_clock.v), whose reset output
// is left unused: the reset stays a free input.
module gva_ghash_equiv_top
  import gva_ghash_pkg::*;
(
    input logic rst_n,
    input logic out_ghash_blk_valid,
    input gva_ghash_out_blk_t out_ghash_blk,
    output logic ghash_out_blk_ready,
    input gva_ghash_key_t out_ghash_key,
    input gva_ghash_word_t out_ghash_ekj0,
    input gva_ghash_word_t out_ghash_restore_state,
    output logic ghash_out_tag_valid,
    output gva_ghash_word_t ghash_out_tag,
    output logic ghash_out_save_valid,
    output gva_ghash_word_t ghash_out_save_state,
    input logic inb_ghash_blk_valid,
    input gva_ghash_blk_t inb_ghash_blk,
    output logic ghash_inb_blk_ready,
    input gva_ghash_key_t inb_ghash_key,
    input gva_ghash_word_t inb_ghash_ekj0,
    input gva_ghash_word_t inb_ghash_expected_tag,
    output logic ghash_inb_result_valid,
    output gva_ghash_result_t ghash_inb_result,
    input logic rd_ghash_blk_valid,
    input gva_ghash_out_blk_t rd_ghash_blk,
    output logic ghash_rd_blk_ready,
    input gva_ghash_key_t rd_ghash_key,
    input gva_ghash_word_t rd_ghash_ekj0,
    input gva_ghash_word_t rd_ghash_expected_tag,
    input gva_ghash_word_t rd_ghash_restore_state,
    output logic ghash_rd_result_valid,
    output gva_ghash_result_t ghash_rd_result,
    output logic ghash_rd_save_valid,
    output gva_ghash_word_t ghash_rd_save_state
);

  logic clk;
  logic unused_reset;

  gva_formal_clock u_clock (
      .clk  (clk),
      .rst_n(unused_reset)
  );

  gva_ghash u_ghash (.*);

endmodule
