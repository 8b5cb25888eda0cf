// Completion timeout sweep

module gva_np_sweep
  import gva_pkg::*;
  import gva_read_pkg::*;
#(
    // Same name as the package size, so that the formal build can shrink it
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_TAGS = gva_pkg::NUM_TAGS,
    /* verilator lint_on VARHIDDEN */
    // Shortest timeout, lowered only by the formal build
    parameter logic [15:0] TIMEOUT_MIN_US = 16'd50,
    localparam int unsigned INDEX_W = (NUM_TAGS > 1) ? $clog2(NUM_TAGS) : 1,
    localparam type tag_t = logic [INDEX_W-1:0]
) (
    input  logic                clk,
    input  logic                rst_n,
    // Settings and link events
    input  logic                svc_npt_tick_us,
    input  logic [        15:0] svc_npt_timeout_us,
    input  logic                flush,
    // Issue time and owner, written when a sub-request is issued or reissued
    input  logic                stamp_write,
    input  tag_t                stamp_tag,
    input  tag_t                stamp_request,
    // Tags that can time out, that rest and that have just started to rest
    input  logic [NUM_TAGS-1:0] tag_timing_vector,
    input  logic [NUM_TAGS-1:0] tag_rest_vector,
    input  logic [NUM_TAGS-1:0] tag_rest_enter_vector,
    // The end port is taken, so the visit is repeated in the next cycle
    input  logic                sweep_hold,
    // Visit of one tag
    output tag_t                sweep_tag,
    output logic                sweep_timeout,
    output tag_t                sweep_request,
    output logic                sweep_rest_start,
    output logic                sweep_rest_end
);

  localparam logic [15:0] TIMEOUT_MAX_US = 16'd50000;

  // Issue time of a tag, or the start of its rest
  typedef struct packed {
    tag_t        request;
    logic [15:0] stamp;
  } stamp_entry_t;

  localparam string STAMP_MACRO = (NUM_TAGS == 32) ? "fakeregfile_32x46" : "flops";

  logic         [15:0] timeout_clamped;
  logic         [15:0] time_q;
  logic         [15:0] time_next;
  logic         [15:0] age;
  logic                aged;
  tag_t                read_tag;
  logic                read_valid_q;
  tag_t                sweep_tag_q;
  logic                stale_q;
  logic                visit;
  logic                write_enable;
  tag_t                write_tag;
  stamp_entry_t        write_data;
  stamp_entry_t        read_data;

  // Clamp the setting
  always_comb begin
    if (svc_npt_timeout_us < TIMEOUT_MIN_US) begin
      timeout_clamped = TIMEOUT_MIN_US;
    end else if (svc_npt_timeout_us > TIMEOUT_MAX_US) begin
      timeout_clamped = TIMEOUT_MAX_US;
    end else begin
      timeout_clamped = svc_npt_timeout_us;
    end
  end

  // Count microsecond ticks
  assign time_next = time_q + 16'(svc_npt_tick_us);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_q <= '0;
    end else if (svc_npt_tick_us) begin
      time_q <= time_next;
    end
  end

  // Step the pointer, or read the same tag again while the end port is taken
  always_comb begin
    if (sweep_hold) begin
      read_tag = sweep_tag_q;
    end else if (32'(sweep_tag_q) == NUM_TAGS - 1) begin
      read_tag = '0;
    end else begin
      read_tag = sweep_tag_q + 1'b1;
    end
  end

  // Write the issue time at issue, and the rest start when the sweep finds a new rest
  assign sweep_rest_start = visit && tag_rest_enter_vector[sweep_tag_q] && !stamp_write;
  assign write_enable = stamp_write || sweep_rest_start;
  assign write_tag = stamp_write ? stamp_tag : sweep_tag_q;
  assign write_data = '{request: stamp_request, stamp: time_next};

  gva_ram_1r1w #(
      .WIDTH($bits(stamp_entry_t)),
      .DEPTH(NUM_TAGS),
      .MACRO(STAMP_MACRO)
  ) u_stamp (
      .clk         (clk),
      .write_enable(write_enable),
      .write_addr  (write_tag[INDEX_W-1:0]),
      .write_data  (write_data),
      .read_enable (1'b1),
      .read_addr   (read_tag[INDEX_W-1:0]),
      .read_data   (read_data)
  );

  // A read is stale when its entry is written in the same cycle, by an issue, a reissue or a
  // rest start. A tag ended or flushed since the read has left its timing or rest state in the
  // flops, which the visit checks again.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      sweep_tag_q  <= '0;
      stale_q      <= 1'b0;
    end else begin
      read_valid_q <= 1'b1;
      sweep_tag_q  <= read_tag;
      stale_q      <= write_enable && (write_tag == read_tag);
    end
  end

  // Visit: the tag has been in its state for more than the timeout
  assign visit = read_valid_q && !stale_q && !flush;
  assign age = time_q - read_data.stamp;
  assign aged = (age > timeout_clamped);

  assign sweep_tag = sweep_tag_q;
  assign sweep_request = read_data.request;
  assign sweep_timeout = visit && tag_timing_vector[sweep_tag_q] && aged;
  assign sweep_rest_end = visit && tag_rest_vector[sweep_tag_q] && aged;

endmodule
