// Register-file FIFO
module gva_fifo_ram #(
    parameter  int unsigned WIDTH   = 64,
    parameter  int unsigned DEPTH   = 16,
    parameter  string       MACRO   = "fakeregfile_64x64",
    localparam int unsigned INDEX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push_valid,
    output logic               push_ready,
    input  logic [  WIDTH-1:0] push_data,
    output logic               pop_valid,
    input  logic               pop_ready,
    output logic [  WIDTH-1:0] pop_data,
    output logic [COUNT_W-1:0] count
);

  logic [INDEX_W-1:0] write_index_q;
  logic [INDEX_W-1:0] read_index_q;
  logic [COUNT_W-1:0] stored_count_q;
  logic               out_valid_q;
  logic               full_q;
  logic [COUNT_W-1:0] count_next;
  logic               push_fire;
  logic               pop_fire;
  logic               read_fire;

  function automatic logic [INDEX_W-1:0] next_index(input logic [INDEX_W-1:0] index);
    return (index == INDEX_W'(DEPTH - 1)) ? '0 : index + 1'b1;
  endfunction

  // The read register of the RAM is the output stage, so an entry counts from push to pop. Ready
  // comes from a flag of its own, to keep the adder off the ready path of the writer.
  assign count = stored_count_q + COUNT_W'(out_valid_q);
  assign push_ready = !full_q;
  assign push_fire = push_valid && push_ready;
  assign pop_valid = out_valid_q;
  assign pop_fire = out_valid_q && pop_ready;
  assign read_fire = (stored_count_q != '0) && (!out_valid_q || pop_ready);
  assign count_next = count + COUNT_W'(push_fire) - COUNT_W'(pop_fire);

  // Advance pointers and counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_index_q  <= '0;
      read_index_q   <= '0;
      stored_count_q <= '0;
      out_valid_q    <= 1'b0;
      full_q         <= 1'b0;
    end else begin
      if (push_fire) begin
        write_index_q <= next_index(write_index_q);
      end
      if (read_fire) begin
        read_index_q <= next_index(read_index_q);
      end
      if (push_fire != read_fire) begin
        stored_count_q <= push_fire ? stored_count_q + 1'b1 : stored_count_q - 1'b1;
      end
      if (read_fire) begin
        out_valid_q <= 1'b1;
      end else if (pop_fire) begin
        out_valid_q <= 1'b0;
      end
      full_q <= (count_next == COUNT_W'(DEPTH));
    end
  end

  // Store entries
  gva_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .MACRO(MACRO)
  ) u_ram (
      .clk         (clk),
      .write_enable(push_fire),
      .write_addr  (write_index_q),
      .write_data  (push_data),
      .read_enable (read_fire),
      .read_addr   (read_index_q),
      .read_data   (pop_data)
  );

endmodule
