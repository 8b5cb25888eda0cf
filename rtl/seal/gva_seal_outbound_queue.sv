// Register-file queue with a one-entry head
module gva_seal_outbound_queue #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 32,
    parameter string MACRO = "fakeregfile_32x46",
    localparam int unsigned INDEX_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // Write side
    input  logic             push,
    input  logic [WIDTH-1:0] push_data,
    output logic             room,

    // Head, taken with pop
    output logic             head_valid,
    output logic [WIDTH-1:0] head,
    input  logic             pop,
    output logic             more
);

  logic [INDEX_W:0] write_q;
  logic [INDEX_W:0] read_q;
  logic             head_valid_q;
  logic             fetch;

  // Refill the head as it is taken
  assign room = (write_q - read_q) < (INDEX_W + 1)'(DEPTH);
  assign more = (write_q != read_q);
  assign fetch = (!head_valid_q || pop) && more;
  assign head_valid = head_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q      <= '0;
      read_q       <= '0;
      head_valid_q <= 1'b0;
    end else begin
      if (push) begin
        write_q <= write_q + 1'b1;
      end
      if (fetch) begin
        read_q <= read_q + 1'b1;
      end
      if (fetch || pop) begin
        head_valid_q <= fetch;
      end
    end
  end

  gva_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .MACRO(MACRO)
  ) u_ram (
      .clk         (clk),
      .write_enable(push),
      .write_addr  (write_q[INDEX_W-1:0]),
      .write_data  (push_data),
      .read_enable (fetch),
      .read_addr   (read_q[INDEX_W-1:0]),
      .read_data   (head)
  );

endmodule
