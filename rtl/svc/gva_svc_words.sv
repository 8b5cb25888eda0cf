// Stored register words
module gva_svc_words
  import gva_pkg::*;
  import gva_svc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Sweep finished, accesses may start
    output logic words_swept,

    // Accesses of this side
    input  logic         own_valid,
    input  svc_word_op_t own_op,
    output logic         own_ready,
    output logic         own_rsp_valid,

    // Accesses of the other side
    input  logic         peer_valid,
    input  svc_word_op_t peer_op,
    output logic         peer_ready,
    output logic         peer_rsp_valid,

    // Read data of the answered access
    output logic [31:0] words_rdata,

    // Message writes taken from the other side
    output logic [NUM_MESSAGES-1:0] message_arrived
);

  localparam int unsigned STORE_W = 32;

  // Sweep every stored word to zero after reset
  logic                    sweeping_q;
  logic [WORD_INDEX_W-1:0] sweep_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweeping_q <= 1'b1;
      sweep_index_q <= '0;
    end else if (sweeping_q) begin
      sweeping_q <= (sweep_index_q != WORD_INDEX_W'(NUM_STORED_WORDS - 1));
      sweep_index_q <= sweep_index_q + 1'b1;
    end
  end

  assign words_swept = !sweeping_q;

  // Merge stage
  logic         merge_valid_q;
  logic         merge_peer_q;
  svc_word_op_t merge_op_q;
  logic         merge_writes;

  assign merge_writes = merge_valid_q && merge_op_q.write;

  // Hold back an access to the word that the merge stage writes in this
  // cycle, because the read would return the word from before the write
  logic own_hazard;
  logic peer_hazard;
  logic own_can;
  logic peer_can;
  logic own_waited_q;

  assign own_hazard = merge_writes && (merge_op_q.index == own_op.index);
  assign peer_hazard = merge_writes && (merge_op_q.index == peer_op.index);
  assign own_can = own_valid && !sweeping_q && !own_hazard;
  assign peer_can = peer_valid && !sweeping_q && !peer_hazard;

  // Take the other side first when both arrive fresh, so that side E's bytes
  // land last, and alternate while both keep waiting
  assign peer_ready = peer_can && (!own_can || !own_waited_q);
  assign own_ready = own_can && !peer_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_waited_q <= 1'b0;
    end else begin
      own_waited_q <= own_valid && !own_ready;
    end
  end

  // Read the word of the taken access
  logic         take;
  svc_word_op_t take_op;

  assign take = own_ready || peer_ready;
  assign take_op = peer_ready ? peer_op : own_op;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_valid_q <= 1'b0;
      merge_peer_q  <= 1'b0;
    end else begin
      merge_valid_q <= take;
      merge_peer_q  <= peer_ready;
    end
  end

  gva_svc_gated_reg #(
      .WIDTH($bits(svc_word_op_t))
  ) u_merge_op (
      .clk(clk),
      .rst_n(rst_n),
      .enable(take),
      .d(take_op),
      .q(merge_op_q)
  );

  // Register file
  logic [            31:0] store_rdata;
  logic                    store_write;
  logic [WORD_INDEX_W-1:0] store_write_index;
  logic [            31:0] store_wdata;

  assign store_write = sweeping_q || (merge_writes && (merge_op_q.byte_enable != '0));
  assign store_write_index = sweeping_q ? sweep_index_q : merge_op_q.index;
  assign store_wdata = sweeping_q ? '0 : merge_bytes(
      store_rdata, merge_op_q.data, merge_op_q.byte_enable
  );

  gva_ram_1r1w #(
      .WIDTH(STORE_W),
      .DEPTH(NUM_WORD_SLOTS),
      .MACRO("fakeregfile_32x46")
  ) u_store (
      .clk         (clk),
      .write_enable(store_write),
      .write_addr  (store_write_index),
      .write_data  (store_wdata),
      .read_enable (take),
      .read_addr   (take_op.index),
      .read_data   (store_rdata)
  );

  // Answer reads one cycle after they are taken
  assign own_rsp_valid = merge_valid_q && !merge_peer_q && !merge_op_q.write;
  assign peer_rsp_valid = merge_valid_q && merge_peer_q && !merge_op_q.write;
  assign words_rdata = store_rdata;

  // Flag the message words that the other side writes
  for (genvar index = 0; index < NUM_MESSAGES; index++) begin : gen_message
    assign message_arrived[index] = peer_ready && peer_op.write && (peer_op.byte_enable != '0) &&
        (peer_op.index == WORD_MESSAGE_IN + WORD_INDEX_W'(index));
  end

endmodule
