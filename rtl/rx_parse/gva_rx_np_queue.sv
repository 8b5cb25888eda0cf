// NP ingress queue

module gva_rx_np_queue
  import gva_pkg::*;
#(
    parameter  int unsigned DEPTH        = 16,
    // Entries of the engine reads, zero where the side has no engine
    parameter  int unsigned COPY_DEPTH   = 0,
    localparam int unsigned INDEX_W      = $clog2(DEPTH),
    localparam int unsigned COUNT_W      = $clog2(DEPTH + 1),
    localparam int unsigned COPY_INDEX_W = (COPY_DEPTH > 1) ? $clog2(COPY_DEPTH) : 1,
    localparam int unsigned COPY_COUNT_W = (COPY_DEPTH > 0) ? $clog2(COPY_DEPTH + 1) : 1,
    localparam int unsigned RAM_ADDR_W   = $clog2(DEPTH + COPY_DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // Requests from routing
    input  logic      rte_npq_valid,
    input  gva_desc_t rte_npq_desc,
    output logic      npq_rte_ready,
    output logic      npq_rte_copy_ready,

    // Requests toward the read path
    output logic      rxp_npt_valid,
    output gva_desc_t rxp_npt_desc,
    input  logic      npt_rxp_ready,

    // Credit release
    output logic npq_credit_nph_valid,
    output logic npq_dec_copy_release
);

  localparam bit HAS_COPY = (COPY_DEPTH != 0);

  logic [     INDEX_W-1:0] write_index_q;
  logic [     INDEX_W-1:0] read_index_q;
  logic [     COUNT_W-1:0] stored_count_q;
  logic                    out_valid_q;
  logic                    out_internal_q;
  logic [     COUNT_W-1:0] npq_count;
  logic                    push_fire;
  logic                    pop_fire;
  logic                    read_fire;

  // Engine entries
  logic [COPY_INDEX_W-1:0] copy_write_index_q;
  logic [COPY_INDEX_W-1:0] copy_read_index_q;
  logic [COPY_COUNT_W-1:0] copy_stored_count_q;
  logic [COPY_COUNT_W-1:0] copy_count;
  logic                    copy_push_fire;
  logic                    read_copy;
  logic                    copy_turn_q;
  logic [  RAM_ADDR_W-1:0] ram_write_addr;
  logic [  RAM_ADDR_W-1:0] ram_read_addr;

  // Enclave sealed reads stored behind the output stage
  logic [       DEPTH-1:0] sealed_q;
  logic [     COUNT_W-1:0] sealed_count_q;
  logic                    push_sealed;
  logic                    read_sealed;

  // The RAM read register is the output stage, so an entry counts from push to pop
  assign npq_count = stored_count_q + COUNT_W'(out_valid_q && !out_internal_q);
  assign copy_count = copy_stored_count_q + COPY_COUNT_W'(out_valid_q && out_internal_q);
  assign npq_rte_ready = (npq_count != COUNT_W'(DEPTH));
  assign npq_rte_copy_ready = HAS_COPY && (copy_count != COPY_COUNT_W'(COPY_DEPTH));
  assign push_fire = rte_npq_valid && !rte_npq_desc.internal && npq_rte_ready;
  assign copy_push_fire = rte_npq_valid && rte_npq_desc.internal && npq_rte_copy_ready;
  assign pop_fire = out_valid_q && npt_rxp_ready;

  // Take the two queues in turn when both hold entries. An engine read never passes a stored
  // enclave sealed read, because the next walker entry that frees must go to the enclave read.
  assign read_copy = HAS_COPY && (copy_stored_count_q != '0) && (sealed_count_q == '0)
      && ((stored_count_q == '0) || copy_turn_q);
  assign read_fire = ((stored_count_q != '0) || read_copy) && (!out_valid_q || npt_rxp_ready);

  // Advance pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_index_q  <= '0;
      read_index_q   <= '0;
      stored_count_q <= '0;
      out_valid_q    <= 1'b0;
      out_internal_q <= 1'b0;
    end else begin
      if (push_fire) begin
        write_index_q <= write_index_q + 1'b1;
      end
      if (read_fire && !read_copy) begin
        read_index_q <= read_index_q + 1'b1;
      end
      if (push_fire != (read_fire && !read_copy)) begin
        stored_count_q <= push_fire ? stored_count_q + 1'b1 : stored_count_q - 1'b1;
      end
      if (read_fire) begin
        out_valid_q    <= 1'b1;
        out_internal_q <= read_copy;
      end else if (pop_fire) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  // Count the stored enclave sealed reads
  assign push_sealed = push_fire && rte_npq_desc.sealed && (rte_npq_desc.verdict == VERDICT_SEALED);
  assign read_sealed = read_fire && !read_copy && sealed_q[read_index_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sealed_q       <= '0;
      sealed_count_q <= '0;
    end else if (HAS_COPY) begin
      if (push_fire) begin
        sealed_q[write_index_q] <= push_sealed;
      end
      if (push_sealed != read_sealed) begin
        sealed_count_q <= push_sealed ? sealed_count_q + 1'b1 : sealed_count_q - 1'b1;
      end
    end
  end

  // Advance the engine pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_write_index_q  <= '0;
      copy_read_index_q   <= '0;
      copy_stored_count_q <= '0;
      copy_turn_q         <= 1'b0;
    end else if (HAS_COPY) begin
      if (copy_push_fire) begin
        copy_write_index_q <= (copy_write_index_q == COPY_INDEX_W'(COPY_DEPTH - 1)) ? '0
            : copy_write_index_q + 1'b1;
      end
      if (read_fire && read_copy) begin
        copy_read_index_q <= (copy_read_index_q == COPY_INDEX_W'(COPY_DEPTH - 1)) ? '0
            : copy_read_index_q + 1'b1;
      end
      if (copy_push_fire != (read_fire && read_copy)) begin
        copy_stored_count_q <= copy_push_fire ? copy_stored_count_q + 1'b1
            : copy_stored_count_q - 1'b1;
      end
      if (read_fire) begin
        copy_turn_q <= !read_copy;
      end
    end
  end

  // Place the engine entries above the controller entries in the same RAM
  assign ram_write_addr = rte_npq_desc.internal
      ? RAM_ADDR_W'(DEPTH) + RAM_ADDR_W'(copy_write_index_q) : RAM_ADDR_W'(write_index_q);
  assign ram_read_addr = read_copy
      ? RAM_ADDR_W'(DEPTH) + RAM_ADDR_W'(copy_read_index_q) : RAM_ADDR_W'(read_index_q);

  // Store descriptors
  gva_ram_1r1w #(
      .WIDTH($bits(gva_desc_t)),
      .DEPTH(DEPTH + COPY_DEPTH),
      .MACRO("fakeregfile_64x64")
  ) u_ram (
      .clk         (clk),
      .write_enable(push_fire || copy_push_fire),
      .write_addr  (ram_write_addr),
      .write_data  (rte_npq_desc),
      .read_enable (read_fire),
      .read_addr   (ram_read_addr),
      .read_data   (rxp_npt_desc)
  );

  assign rxp_npt_valid = out_valid_q;
  assign npq_dec_copy_release = pop_fire && out_internal_q;

  // Release NPH as a controller request leaves
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      npq_credit_nph_valid <= 1'b0;
    end else begin
      npq_credit_nph_valid <= pop_fire && !out_internal_q;
    end
  end

endmodule
