// RX header decode stage

module gva_rx_decode
  import gva_pkg::*;
#(
    parameter bit          COPY_INPUT   = 1'b0,
    parameter int unsigned COPY_ENTRIES = 2,
    // Same name as the package size, so that the formal builds can shrink it
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned RECORD_BYTES = gva_pkg::RECORD_BYTES
    /* verilator lint_on VARHIDDEN */
) (
    input logic clk,
    input logic rst_n,

    // Controller RX stream
    input  logic                  ctl_rxp_valid,
    input  gva_beat_t             ctl_rxp_beat,
    input  logic      [BAR_W-1:0] ctl_rxp_bar,
    output logic                  rxp_ctl_ready,

    // Engine requests, each offered whole
    input  logic      copy_rxp_valid,
    input  gva_beat_t copy_rxp_beat,
    output logic      rxp_copy_ready,

    // Engine reads that leave, from routing and from the NP queue
    input logic rte_dec_copy_release,
    input logic npq_dec_copy_release,

    // Only the size limits are used
    /* verilator lint_off UNUSEDSIGNAL */
    input gva_link_status_t ctl_rxp_status,
    /* verilator lint_on UNUSEDSIGNAL */

    // Decoded stream toward translation, with its fields valid with sop
    output logic                  dec_xlt_valid,
    output gva_beat_t             dec_xlt_beat,
    output kind_e                 dec_xlt_kind,
    output logic      [BAR_W-1:0] dec_xlt_bar,
    output window_e               dec_xlt_window,
    output verdict_e              dec_xlt_verdict,
    output pnum_t                 dec_xlt_pnum,
    output logic                  dec_xlt_internal,
    input  logic                  xlt_dec_ready,

    // Posted numbering
    output pnum_t dec_pnum_next,

    // Posted credit release
    output logic                     dec_credit_ph_valid,
    output logic                     dec_credit_pd_valid,
    output logic [DATA_CREDIT_W-1:0] dec_credit_pd_count
);

  localparam int unsigned BEATS_W = 9;
  localparam int unsigned LENGTH_FULL_W = LENGTH_W + 1;
  localparam int unsigned RECORD_DW = RECORD_BYTES / 4;
  localparam int unsigned RECORD_SHIFT = $clog2(RECORD_BYTES);
  localparam logic [BAR_W-1:0] LUT_BAR = BAR_W'(4);
  localparam int unsigned COPY_CREDIT_W = (COPY_ENTRIES > 0) ? $clog2(COPY_ENTRIES + 1) : 1;

  // Entry skid register
  logic skid_valid_q;
  logic skid_load;
  logic skid_clk;
  gva_beat_t skid_beat_q;
  logic [BAR_W-1:0] skid_bar_q;
  logic in_valid;
  gva_beat_t in_beat;
  logic [BAR_W-1:0] in_bar;
  logic in_ready;

  // Merge of the engine requests
  logic ctl_valid;
  gva_beat_t ctl_beat;
  logic ctl_taken;
  logic mid_tlp_q;
  logic source_copy_q;
  logic copy_turn_q;
  logic pick_copy;
  logic select_copy;
  logic copy_admissible;
  logic copy_reserve;
  logic [COPY_CREDIT_W-1:0] copy_credit_q;

  // Header fields
  // Reserved header bits are not checked
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] header_dw0;
  logic [31:0] header_dw1;
  logic [31:0] header_dw2;
  logic [31:0] header_dw3;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [2:0] fmt;
  logic [4:0] tlp_type;
  logic header_4dw;
  logic with_data;
  logic [LENGTH_FULL_W-1:0] length_dw;
  logic [3:0] first_be;
  logic [3:0] last_be;
  logic [11:2] address;
  logic [1:0] first_lane;

  // Encodings
  logic is_memory;
  logic is_read_lock;
  logic is_io;
  logic is_config;
  logic is_message;
  logic is_completion;
  logic is_atomic;
  logic is_reserved;
  logic is_posted;
  kind_e kind;

  // Malformed rules
  logic [LENGTH_FULL_W-1:0] payload_limit_dw;
  logic [LENGTH_FULL_W-1:0] read_limit_dw;
  logic [LENGTH_FULL_W:0] page_end_dw;
  logic over_payload;
  logic over_read;
  logic crosses_page;
  logic bad_byte_enables;
  logic [LENGTH_FULL_W:0] record_end_dw;
  logic record_misfit;
  logic malformed;

  // Routing
  window_e window;
  verdict_e verdict;

  // Beat framing
  logic [BEATS_W-1:0] beats_expected;
  logic [BEATS_W-1:0] beats_left_q;
  logic [BEATS_W-1:0] beats_left_now;
  logic discard_q;
  logic beat_fire;
  logic beat_last_expected;
  logic beat_truncate;
  logic beat_short;
  gva_beat_t beat_out;

  // Posted credit bookkeeping
  logic posted_q;
  logic [DATA_CREDIT_W-1:0] pd_count_q;
  logic [DATA_CREDIT_W-1:0] pd_count_now;
  logic posted_now;

  // Output stage
  logic beat_clk;
  logic header_clk;
  kind_e kind_q;
  logic [BAR_W-1:0] bar_q;
  window_e window_q;
  verdict_e verdict_q;
  pnum_t stamp_q;
  logic internal_q;
  logic out_valid_q;
  logic out_load;
  pnum_t pnum_q;

  // Register the ready at the entry
  // The ready to the controller comes from the skid register alone, so no path runs from the
  // stages behind it to the port. Every beat taken is written to the skid bank and is kept there
  // when the stage behind does not take it in the same cycle.
  assign rxp_ctl_ready = !skid_valid_q;
  assign skid_load = ctl_rxp_valid && !skid_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_valid_q <= 1'b0;
    end else begin
      skid_valid_q <= (skid_valid_q || ctl_rxp_valid) && !ctl_taken;
    end
  end

  gva_clock_gate u_skid_gate (
      .clk        (clk),
      .enable     (skid_load),
      .test_enable(1'b0),
      .clk_gated  (skid_clk)
  );

  always_ff @(posedge skid_clk) begin
    skid_beat_q <= ctl_rxp_beat;
    skid_bar_q  <= ctl_rxp_bar;
  end

  // Feed the controller side from the skid register first
  assign ctl_valid = skid_valid_q || ctl_rxp_valid;
  assign ctl_beat = skid_valid_q ? skid_beat_q : ctl_rxp_beat;

  // Admit an engine read only with an NP queue entry of its own kept for it, so that it never
  // waits in the stages behind and stops the controller traffic there
  assign copy_admissible = copy_rxp_beat.data[30] || (copy_credit_q != '0);
  assign copy_reserve = beat_fire && select_copy && !mid_tlp_q && !in_beat.data[30];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_credit_q <= COPY_CREDIT_W'(COPY_ENTRIES);
    end else if (COPY_INPUT) begin
      copy_credit_q <= copy_credit_q - COPY_CREDIT_W'(copy_reserve)
          + COPY_CREDIT_W'(rte_dec_copy_release) + COPY_CREDIT_W'(npq_dec_copy_release);
    end
  end

  // Pick a source at each TLP boundary, taking turns when both wait
  assign pick_copy = COPY_INPUT && copy_rxp_valid && copy_admissible && (!ctl_valid || copy_turn_q);
  assign select_copy = mid_tlp_q ? source_copy_q : pick_copy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mid_tlp_q     <= 1'b0;
      source_copy_q <= 1'b0;
      copy_turn_q   <= 1'b0;
    end else if (beat_fire) begin
      mid_tlp_q <= !in_beat.eop;
      if (!mid_tlp_q) begin
        source_copy_q <= select_copy;
        copy_turn_q   <= !select_copy;
      end
    end
  end

  // An engine request hits the LUT window at its header address
  assign in_valid = select_copy ? copy_rxp_valid : ctl_valid;
  assign in_beat = select_copy ? copy_rxp_beat : ctl_beat;
  assign in_bar = select_copy ? LUT_BAR : (skid_valid_q ? skid_bar_q : ctl_rxp_bar);
  assign ctl_taken = !select_copy && in_ready;
  assign rxp_copy_ready = select_copy && in_ready;

  // Split the header
  assign header_dw0 = in_beat.data[31:0];
  assign header_dw1 = in_beat.data[63:32];
  assign header_dw2 = in_beat.data[95:64];
  assign header_dw3 = in_beat.data[127:96];
  assign fmt = header_dw0[31:29];
  assign tlp_type = header_dw0[28:24];
  assign header_4dw = fmt[0];
  assign with_data = fmt[1];
  assign length_dw = (header_dw0[9:0] == '0) ? LENGTH_FULL_W'(1024) : LENGTH_FULL_W'(header_dw0[9:0]);
  assign first_be = header_dw1[3:0];
  assign last_be = header_dw1[7:4];
  assign address = header_4dw ? header_dw3[11:2] : header_dw2[11:2];
  assign first_lane = header_4dw ? header_dw3[3:2] : header_dw2[3:2];

  // Classify Fmt and Type
  assign is_memory = !fmt[2] && (tlp_type == 5'b00000);
  assign is_read_lock = (fmt[2:1] == 2'b00) && (tlp_type == 5'b00001);
  assign is_io = (fmt[2] == 1'b0) && (fmt[0] == 1'b0) && (tlp_type == 5'b00010);
  assign is_config = (fmt[2] == 1'b0) && (fmt[0] == 1'b0) && (tlp_type[4:1] == 4'b0010);
  assign is_message = (fmt[2] == 1'b0) && (fmt[0] == 1'b1) && (tlp_type[4:3] == 2'b10);
  assign is_completion = (fmt[2] == 1'b0) && (fmt[0] == 1'b0) && (tlp_type[4:1] == 4'b0101);
  assign is_atomic = (fmt[2:1] == 2'b01)
      && ((tlp_type == 5'b01100) || (tlp_type == 5'b01101) || (tlp_type == 5'b01110));
  assign is_reserved = !(is_memory || is_read_lock || is_io || is_config || is_message
      || is_completion || is_atomic);

  always_comb begin
    if (is_reserved) begin
      kind = KIND_MALFORMED;
    end else if (is_memory) begin
      kind = with_data ? KIND_MWR : KIND_MRD;
    end else if (is_completion) begin
      kind = KIND_CPL;
    end else if (is_message) begin
      kind = KIND_OTHER_POSTED;
    end else begin
      kind = KIND_OTHER_NP;
    end
  end

  // Reserved encodings are handled as posted, so they are dropped without a completion
  assign is_posted = (kind == KIND_MWR) || (kind == KIND_OTHER_POSTED) || (kind == KIND_MALFORMED);

  // Check sizes against the link settings
  assign payload_limit_dw = LENGTH_FULL_W'(size_code_bytes(ctl_rxp_status.max_payload) >> 2);
  assign read_limit_dw = LENGTH_FULL_W'(size_code_bytes(ctl_rxp_status.max_read_request) >> 2);
  assign page_end_dw = {2'b00, address[11:2]} + {1'b0, length_dw};
  assign over_payload = with_data && !is_reserved && !select_copy && (length_dw > payload_limit_dw);
  assign over_read = (is_memory || is_read_lock) && !with_data && !select_copy
      && (length_dw > read_limit_dw);
  assign crosses_page = (is_memory || is_read_lock) && (page_end_dw > (LENGTH_FULL_W + 1)'(1024));
  assign bad_byte_enables = (is_memory || is_read_lock || is_io || is_config)
      && ((length_dw == LENGTH_FULL_W'(1)) ? (last_be != 4'h0)
                                           : ((first_be == 4'h0) || (last_be == 4'h0)));

  // Hold an engine write to whole DWs inside one record
  assign record_end_dw = (LENGTH_FULL_W + 1)'(address[RECORD_SHIFT-1:2]) + {1'b0, length_dw};
  assign record_misfit = select_copy && with_data
      && ((record_end_dw > (LENGTH_FULL_W + 1)'(RECORD_DW)) || (first_be != 4'hF)
          || (last_be != ((length_dw == LENGTH_FULL_W'(1)) ? 4'h0 : 4'hF)));

  assign malformed = is_reserved || over_payload || over_read || crosses_page || bad_byte_enables
      || record_misfit;

  // Pick the window and the first verdict
  always_comb begin
    window  = WIN_NONE;
    verdict = VERDICT_FORWARD;
    if (malformed) begin
      verdict = VERDICT_MALFORMED;
    end else if (!is_memory && (!is_completion || select_copy)) begin
      verdict = VERDICT_UNSUPPORTED;
    end else if (is_completion) begin
      verdict = VERDICT_FORWARD;
    end else begin
      case (in_bar)
        3'd0: begin
          window  = WIN_REGS;
          verdict = (length_dw <= LENGTH_FULL_W'(2)) ? VERDICT_REGISTER : VERDICT_UNSUPPORTED;
        end
        3'd1: window = WIN_DIRECT0;
        3'd2: window = WIN_DIRECT1;
        3'd4: window = WIN_LUT;
        default: verdict = VERDICT_WINDOW_MISS;
      endcase
    end
  end

  // Count beats from the length field
  assign beats_expected = with_data
      ? BEATS_W'((LENGTH_FULL_W + 1)'(first_lane) + (LENGTH_FULL_W + 1)'(length_dw)
                 + (LENGTH_FULL_W + 1)'(3)) >> 2
      : '0;
  assign beats_left_now = in_beat.sop ? beats_expected : beats_left_q;
  assign beat_last_expected = (beats_left_now == '0);
  assign beat_truncate = beat_last_expected && !in_beat.eop;
  assign beat_short = in_beat.eop && !beat_last_expected;

  // Take a beat
  assign out_load = !out_valid_q || xlt_dec_ready;
  assign in_ready = discard_q || out_load;
  assign beat_fire = in_valid && in_ready;

  always_comb begin
    beat_out         = in_beat;
    beat_out.eop     = in_beat.eop || beat_truncate;
    beat_out.nullify = beat_truncate || beat_short;
  end

  // Track the beats left and the discard of a long TLP
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_left_q <= '0;
      discard_q    <= 1'b0;
    end else if (beat_fire) begin
      if (discard_q) begin
        discard_q <= !in_beat.eop;
      end else begin
        beats_left_q <= beat_last_expected ? '0 : beats_left_now - 1'b1;
        discard_q    <= beat_truncate;
      end
    end
  end

  // Output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (out_load) begin
      out_valid_q <= in_valid && !discard_q;
    end
  end

  // Gate the beat and header banks, since ASAP7 flops have no enable
  gva_clock_gate u_beat_gate (
      .clk        (clk),
      .enable     (beat_fire && !discard_q),
      .test_enable(1'b0),
      .clk_gated  (beat_clk)
  );

  gva_clock_gate u_header_gate (
      .clk        (clk),
      .enable     (beat_fire && !discard_q && in_beat.sop),
      .test_enable(1'b0),
      .clk_gated  (header_clk)
  );

  always_ff @(posedge beat_clk) begin
    dec_xlt_beat <= beat_out;
  end

  always_ff @(posedge header_clk) begin
    kind_q     <= kind;
    bar_q      <= in_bar;
    window_q   <= window;
    verdict_q  <= verdict;
    stamp_q    <= pnum_q;
    internal_q <= select_copy;
  end

  // Translation reads the header fields from the registered beat itself
  assign dec_xlt_kind     = kind_q;
  assign dec_xlt_bar      = bar_q;
  assign dec_xlt_window   = window_q;
  assign dec_xlt_verdict  = verdict_q;
  assign dec_xlt_pnum     = stamp_q;
  assign dec_xlt_internal = internal_q;

  assign dec_xlt_valid    = out_valid_q;

  // Number posted TLPs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pnum_q <= '0;
    end else if (beat_fire && !discard_q && in_beat.sop && is_posted) begin
      pnum_q <= pnum_q + 1'b1;
    end
  end

  assign dec_pnum_next = pnum_q;

  // Keep the posted credit of the TLP in flight
  assign pd_count_now = in_beat.sop
      ? (with_data ? DATA_CREDIT_W'((length_dw + LENGTH_FULL_W'(3)) >> 2) : '0)
      : pd_count_q;
  assign posted_now = in_beat.sop ? is_posted : posted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      posted_q   <= 1'b0;
      pd_count_q <= '0;
    end else if (beat_fire && !discard_q && in_beat.sop) begin
      posted_q   <= is_posted;
      pd_count_q <= pd_count_now;
    end
  end

  // Release posted credits on the eop that leaves the skid register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_credit_ph_valid <= 1'b0;
      dec_credit_pd_valid <= 1'b0;
      dec_credit_pd_count <= '0;
    end else begin
      dec_credit_ph_valid <= ctl_taken && in_valid && in_beat.eop && posted_now;
      dec_credit_pd_valid <= ctl_taken && in_valid && in_beat.eop && posted_now
          && (pd_count_now != '0);
      dec_credit_pd_count <= pd_count_now;
    end
  end

endmodule
