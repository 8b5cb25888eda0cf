// Posted pass stage
module gva_seal_pass
  import gva_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Posted stream from rx_parse
    input  logic      rxp_seal_valid,
    input  gva_beat_t rxp_seal_beat,
    input  gva_desc_t rxp_seal_desc,
    output logic      seal_rxp_ready,

    // Posted stream to tx_order of the other side
    output logic      seal_txo_valid,
    output gva_beat_t seal_txo_beat,
    output gva_desc_t seal_txo_desc,
    input  logic      txo_seal_ready,

    output gva_events_t    seal_svc_events,
    output gva_error_log_t seal_svc_error
);

  // Accept after reset
  logic running_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  logic            valid_s1;
  gva_beat_t       beat_s1;
  gva_desc_t       desc_s1;
  logic            valid_s2;
  gva_beat_t       beat_s2;
  gva_desc_t       desc_s2;
  logic            advance_s2;
  logic            move_s1;
  logic            input_fire;
  logic            dropping_q;
  logic            drop_start;
  logic            load_s1;
  gva_beat_t       beat_in;
  gva_desc_t       desc_in;
  logic            drop_fire;
  logic      [3:0] drop_cause;

  assign advance_s2 = !valid_s2 || txo_seal_ready;
  assign move_s1 = valid_s1 && advance_s2;
  assign seal_rxp_ready = running_q && (!valid_s1 || move_s1);
  assign input_fire = rxp_seal_valid && seal_rxp_ready;

  // Sealed writes are not sealed yet, so drop them and retire their numbers
  assign drop_start = rxp_seal_beat.sop && !rxp_seal_desc.marker &&
      (rxp_seal_desc.sealed || (rxp_seal_desc.window == WIN_META));
  assign load_s1 = input_fire && (rxp_seal_beat.sop || !dropping_q);
  assign drop_fire = input_fire && drop_start;
  assign drop_cause = rxp_seal_desc.hdr.poisoned ? 4'(EVENT_POISON_DROP) : 4'(EVENT_SEALED_DROP);

  always_comb begin
    beat_in = rxp_seal_beat;
    desc_in = rxp_seal_desc;
    if (drop_start) begin
      beat_in = '0;
      beat_in.sop = 1'b1;
      beat_in.eop = 1'b1;
      desc_in = '0;
      desc_in.pnum = rxp_seal_desc.pnum;
      desc_in.last = 1'b1;
      desc_in.marker = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropping_q <= 1'b0;
    end else if (input_fire) begin
      dropping_q <= drop_start && !rxp_seal_beat.eop;
      if (!rxp_seal_beat.sop && dropping_q) begin
        dropping_q <= !rxp_seal_beat.eop;
      end
    end
  end

  // First stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else if (load_s1 || move_s1) begin
      valid_s1 <= load_s1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_s1 <= '0;
      desc_s1 <= '0;
    end else if (load_s1) begin
      beat_s1 <= beat_in;
      desc_s1 <= desc_in;
    end
  end

  // Output stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else if (advance_s2) begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_s2 <= '0;
      desc_s2 <= '0;
    end else if (move_s1) begin
      beat_s2 <= beat_s1;
      desc_s2 <= desc_s1;
    end
  end

  assign seal_txo_valid = valid_s2;
  assign seal_txo_beat  = beat_s2;
  assign seal_txo_desc  = desc_s2;

  // Count drops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seal_svc_events <= '0;
    end else begin
      seal_svc_events <= '0;
      if (drop_fire) begin
        seal_svc_events[drop_cause] <= 1'b1;
      end
    end
  end

  // Log dropped headers
  logic              error_valid_q;
  logic [       3:0] error_cause_q;
  logic [DATA_W-1:0] error_header_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_valid_q <= 1'b0;
      error_cause_q <= '0;
    end else begin
      error_valid_q <= drop_fire;
      if (drop_fire) begin
        error_cause_q <= drop_cause;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (drop_fire) begin
      error_header_q <= rxp_seal_beat.data;
    end
  end

  assign seal_svc_error = '{valid: error_valid_q, cause: error_cause_q, header: error_header_q};

endmodule
