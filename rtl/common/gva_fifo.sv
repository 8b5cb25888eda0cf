// Flop FIFO
module gva_fifo #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
    localparam int unsigned INDEX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               flush,
    input  logic               push_valid,
    output logic               push_ready,
    input  logic [  WIDTH-1:0] push_data,
    output logic               pop_valid,
    input  logic               pop_ready,
    output logic [  WIDTH-1:0] pop_data,
    output logic [COUNT_W-1:0] count
);

  logic [  WIDTH-1:0] entries     [DEPTH];
  logic [INDEX_W-1:0] write_index;
  logic [INDEX_W-1:0] read_index;
  logic               push_fire;
  logic               pop_fire;

  assign push_ready = (count != COUNT_W'(DEPTH));
  assign pop_valid  = (count != '0);
  assign pop_data   = entries[read_index];
  assign push_fire  = push_valid && push_ready;
  assign pop_fire   = pop_valid && pop_ready;

  // Advance pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_index <= '0;
      read_index  <= '0;
      count       <= '0;
    end else if (flush) begin
      write_index <= '0;
      read_index  <= '0;
      count       <= '0;
    end else begin
      if (push_fire) begin
        write_index <= (write_index == INDEX_W'(DEPTH - 1)) ? '0 : write_index + 1'b1;
      end
      if (pop_fire) begin
        read_index <= (read_index == INDEX_W'(DEPTH - 1)) ? '0 : read_index + 1'b1;
      end
      if (push_fire != pop_fire) begin
        count <= push_fire ? count + 1'b1 : count - 1'b1;
      end
    end
  end

  // Store data
  always_ff @(posedge clk) begin
    if (push_fire) begin
      entries[write_index] <= push_data;
    end
  end

endmodule
