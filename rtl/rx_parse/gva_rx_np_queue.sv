// NP ingress queue

module gva_rx_np_queue
  import gva_pkg::*;
#(
    parameter  int unsigned DEPTH   = 16,
    localparam int unsigned INDEX_W = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Requests from routing
    input  logic      rte_npq_valid,
    input  gva_desc_t rte_npq_desc,
    output logic      npq_rte_ready,

    // Requests toward the read path
    output logic      rxp_npt_valid,
    output gva_desc_t rxp_npt_desc,
    input  logic      npt_rxp_ready,

    // Credit release
    output logic npq_credit_nph_valid
);

  logic [INDEX_W-1:0] write_index_q;
  logic [INDEX_W-1:0] read_index_q;
  logic [COUNT_W-1:0] stored_count_q;
  logic               out_valid_q;
  logic [COUNT_W-1:0] npq_count;
  logic               push_fire;
  logic               pop_fire;
  logic               read_fire;

  // The RAM read register is the output stage, so an entry counts from push to pop
  assign npq_count = stored_count_q + COUNT_W'(out_valid_q);
  assign npq_rte_ready = (npq_count != COUNT_W'(DEPTH));
  assign push_fire = rte_npq_valid && npq_rte_ready;
  assign pop_fire = out_valid_q && npt_rxp_ready;
  assign read_fire = (stored_count_q != '0) && (!out_valid_q || npt_rxp_ready);

  // Advance pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_index_q  <= '0;
      read_index_q   <= '0;
      stored_count_q <= '0;
      out_valid_q    <= 1'b0;
    end else begin
      if (push_fire) begin
        write_index_q <= write_index_q + 1'b1;
      end
      if (read_fire) begin
        read_index_q <= read_index_q + 1'b1;
      end
      if (push_fire != read_fire) begin
        stored_count_q <= push_fire ? stored_count_q + 1'b1 : stored_count_q - 1'b1;
      end
      if (read_fire) begin
        out_valid_q <= 1'b1;
      end else if (pop_fire) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  // Store descriptors
  gva_ram_1r1w #(
      .WIDTH($bits(gva_desc_t)),
      .DEPTH(DEPTH),
      .MACRO("fakeregfile_64x64")
  ) u_ram (
      .clk         (clk),
      .write_enable(push_fire),
      .write_addr  (write_index_q),
      .write_data  (rte_npq_desc),
      .read_enable (read_fire),
      .read_addr   (read_index_q),
      .read_data   (rxp_npt_desc)
  );

  assign rxp_npt_valid = out_valid_q;

  // Release NPH as a request leaves
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      npq_credit_nph_valid <= 1'b0;
    end else begin
      npq_credit_nph_valid <= pop_fire;
    end
  end

endmodule
