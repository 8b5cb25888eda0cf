// Register-file FIFO checker
module gva_fifo_ram_sva #(
    parameter int unsigned WIDTH   = 64,
    parameter int unsigned DEPTH   = 16,
    parameter int unsigned COUNT_W = 5
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push_valid,
    input logic               push_ready,
    input logic [  WIDTH-1:0] push_data,
    input logic               pop_valid,
    input logic               pop_ready,
    input logic [  WIDTH-1:0] pop_data,
    input logic [COUNT_W-1:0] count,
    input logic [COUNT_W-1:0] stored_count_q,
    input logic               out_valid_q,
    input logic               full_q,
    input logic               read_fire
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic [WIDTH-1:0] expected[$];

  // Queue invariants
  a_no_push_when_full :
  assert property (push_valid && push_ready |-> count < COUNT_W'(DEPTH));
  a_no_pop_when_empty :
  assert property (pop_valid |-> count != '0);
  a_no_read_when_empty :
  assert property (read_fire |-> stored_count_q != '0);
  a_count_bound :
  assert property (count <= COUNT_W'(DEPTH));
  a_full_flag :
  assert property (full_q == (count == COUNT_W'(DEPTH)));
  a_count_step :
  assert property (count == $past(
      count
  ) + COUNT_W'($past(
      push_valid && push_ready
  )) - COUNT_W'($past(
      pop_valid && pop_ready
  )));
  a_head_held :
  assert property (pop_valid && !pop_ready |=> pop_valid && $stable(pop_data));

  // Entries leave in the order they came, with their data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected.delete();
    end else begin
      if (pop_valid && pop_ready) begin
        a_pop_order : assert (expected.size() > 0 && pop_data == expected[0]);
        if (expected.size() > 0) begin
          void'(expected.pop_front());
        end
      end
      if (push_valid && push_ready) begin
        expected.push_back(push_data);
      end
    end
  end

  c_full :
  cover property (count == COUNT_W'(DEPTH));
  c_push_pop :
  cover property (push_valid && push_ready && pop_valid && pop_ready);

endmodule

bind gva_fifo_ram gva_fifo_ram_sva #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_gva_fifo_ram_sva (.*);
