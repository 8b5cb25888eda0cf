// Test plan cover points at the bridge ports

module gva_bridge_cover
  import gva_pkg::*;
  import gva_copy_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                ectl_brg_rx_valid,
    input gva_beat_t           ectl_brg_rx_beat,
    input logic [BAR_W-1:0]    ectl_brg_rx_bar,
    input logic                brg_ectl_rx_ready,
    input logic                brg_ectl_tx_valid,
    input gva_beat_t           brg_ectl_tx_beat,
    input logic                ectl_brg_tx_ready,
    input logic                brg_ectl_irq_valid,
    input logic [VECTOR_W-1:0] brg_ectl_irq_vector,
    input logic                ectl_brg_irq_ready,
    input gva_link_status_t    ectl_brg_status,
    input logic                hctl_brg_rx_valid,
    input gva_beat_t           hctl_brg_rx_beat,
    input logic [BAR_W-1:0]    hctl_brg_rx_bar,
    input logic                brg_hctl_rx_ready,
    input logic                brg_hctl_tx_valid,
    input gva_beat_t           brg_hctl_tx_beat,
    input logic                hctl_brg_tx_ready,
    input logic                brg_hctl_irq_valid,
    input logic                hctl_brg_irq_ready,
    input gva_link_status_t    hctl_brg_status
);

  localparam int unsigned NUM_SIDES = 2;
  localparam int unsigned SIDE_E = 0;
  localparam int unsigned SIDE_H = 1;
  localparam int unsigned NUM_READ_SIZES = 6;
  localparam int unsigned NUM_WRITE_SIZES = 3;
  localparam logic [2:0] STATUS_UR = 3'b001;
  localparam logic [2:0] STATUS_CA = 3'b100;

  // Header fields of a beat 0
  function automatic logic [7:0] fmt_type(gva_beat_t beat);
    return beat.data[31:24];
  endfunction

  function automatic logic is_write(gva_beat_t beat);
    return fmt_type(beat) == FMT_TYPE_MWR32 || fmt_type(beat) == FMT_TYPE_MWR64;
  endfunction

  function automatic logic is_read(gva_beat_t beat);
    return fmt_type(beat) == FMT_TYPE_MRD32 || fmt_type(beat) == FMT_TYPE_MRD64;
  endfunction

  function automatic logic is_completion(gva_beat_t beat);
    return fmt_type(beat) == FMT_TYPE_CPL || fmt_type(beat) == FMT_TYPE_CPLD;
  endfunction

  // Header beats taken on each stream, indexed by side
  logic                  rx_header                        [NUM_SIDES];
  gva_beat_t             rx_beat                          [NUM_SIDES];
  logic      [BAR_W-1:0] rx_bar                           [NUM_SIDES];
  logic                  tx_header                        [NUM_SIDES];
  logic                  tx_last                          [NUM_SIDES];
  gva_beat_t             tx_beat                          [NUM_SIDES];
  gva_link_status_t      status                           [NUM_SIDES];
  logic                  irq_taken                        [NUM_SIDES];
  logic                  link_up_q                        [NUM_SIDES];
  logic                  ports_open_q;

  assign rx_header[SIDE_E] = ectl_brg_rx_valid && brg_ectl_rx_ready && ectl_brg_rx_beat.sop;
  assign rx_header[SIDE_H] = hctl_brg_rx_valid && brg_hctl_rx_ready && hctl_brg_rx_beat.sop;
  assign rx_beat[SIDE_E] = ectl_brg_rx_beat;
  assign rx_beat[SIDE_H] = hctl_brg_rx_beat;
  assign rx_bar[SIDE_E] = ectl_brg_rx_bar;
  assign rx_bar[SIDE_H] = hctl_brg_rx_bar;
  assign tx_header[SIDE_E] = brg_ectl_tx_valid && ectl_brg_tx_ready && brg_ectl_tx_beat.sop;
  assign tx_header[SIDE_H] = brg_hctl_tx_valid && hctl_brg_tx_ready && brg_hctl_tx_beat.sop;
  assign tx_last[SIDE_E] = brg_ectl_tx_valid && ectl_brg_tx_ready && brg_ectl_tx_beat.eop;
  assign tx_last[SIDE_H] = brg_hctl_tx_valid && hctl_brg_tx_ready && brg_hctl_tx_beat.eop;
  assign tx_beat[SIDE_E] = brg_ectl_tx_beat;
  assign tx_beat[SIDE_H] = brg_hctl_tx_beat;
  assign status[SIDE_E] = ectl_brg_status;
  assign status[SIDE_H] = hctl_brg_status;
  assign irq_taken[SIDE_E] = brg_ectl_irq_valid && ectl_brg_irq_ready;
  assign irq_taken[SIDE_H] = brg_hctl_irq_valid && hctl_brg_irq_ready;

  // Track link state and the first open cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_up_q[SIDE_E] <= 1'b0;
      link_up_q[SIDE_H] <= 1'b0;
      ports_open_q <= 1'b0;
    end else begin
      link_up_q[SIDE_E] <= ectl_brg_status.link_up;
      link_up_q[SIDE_H] <= hctl_brg_status.link_up;
      ports_open_q <= ports_open_q || brg_ectl_rx_ready || brg_hctl_rx_ready;
    end
  end

  // Copy engine accesses of side E: BAR0 requests with a 3DW header, and the completion or
  // payload beat that follows them
  localparam int unsigned NUM_COPY_STATES = 4;
  localparam int unsigned NUM_COPY_CAUSES = 15;
  localparam int unsigned COPY_CONTROL_LANE = 1;
  localparam int unsigned COPY_STATUS_LANE = 2;

  function automatic logic [REG_ADDR_W-1:0] register_offset(gva_beat_t beat);
    return {beat.data[77:66], 2'b00};
  endfunction

  logic                  copy_request;
  logic [REG_ADDR_W-1:0] copy_offset;
  logic                  control_data_next;
  logic                  status_read_open;
  logic [7:0]            status_read_tag;
  logic                  status_data_next;
  logic                  status_value_valid;
  logic [7:0]            status_value;
  logic                  copy_irq_enable;
  logic [VECTOR_W-1:0]   copy_vector;

  assign copy_request = rx_header[SIDE_E] && ectl_brg_rx_bar == '0 && !ectl_brg_rx_beat.data[29];
  assign copy_offset = register_offset(ectl_brg_rx_beat);

  // Follow the engine's control setting and the values of COPY_STATUS reads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      control_data_next <= 1'b0;
      status_read_open <= 1'b0;
      status_read_tag <= '0;
      status_data_next <= 1'b0;
      status_value_valid <= 1'b0;
      status_value <= '0;
      copy_irq_enable <= 1'b0;
      copy_vector <= '0;
    end else begin
      status_value_valid <= 1'b0;
      if (copy_request && is_write(ectl_brg_rx_beat) && copy_offset == OFFSET_COPY_CONTROL)
        control_data_next <= 1'b1;
      else if (control_data_next && ectl_brg_rx_valid && brg_ectl_rx_ready) begin
        control_data_next <= 1'b0;
        copy_irq_enable <= ectl_brg_rx_beat.data[32*COPY_CONTROL_LANE+1];
        copy_vector <= ectl_brg_rx_beat.data[32*COPY_CONTROL_LANE+8+:VECTOR_W];
      end
      if (copy_request && is_read(ectl_brg_rx_beat) && copy_offset == OFFSET_COPY_STATUS) begin
        status_read_open <= 1'b1;
        status_read_tag <= ectl_brg_rx_beat.data[47:40];
      end
      if (tx_header[SIDE_E] && fmt_type(brg_ectl_tx_beat) == FMT_TYPE_CPLD && status_read_open &&
          brg_ectl_tx_beat.data[79:72] == status_read_tag) begin
        status_read_open <= 1'b0;
        status_data_next <= 1'b1;
      end else if (status_data_next && brg_ectl_tx_valid && ectl_brg_tx_ready) begin
        status_data_next <= 1'b0;
        status_value_valid <= 1'b1;
        status_value <= brg_ectl_tx_beat.data[32*COPY_STATUS_LANE+:8];
      end
    end
  end

  // Engine registers written, each state read, each stop cause read, and the engine's interrupt
  cover property (@(posedge clk) disable iff (!rst_n)
    copy_request && is_write(ectl_brg_rx_beat) && copy_offset == OFFSET_COPY_PRODUCER);
  cover property (@(posedge clk) disable iff (!rst_n)
    copy_request && is_write(ectl_brg_rx_beat) && copy_offset == OFFSET_COPY_ERROR_CLEAR);
  for (genvar state = 0; state < NUM_COPY_STATES; state++) begin : gen_copy_state
    cover property (@(posedge clk) disable iff (!rst_n)
      status_value_valid && status_value[1:0] == 2'(state));
  end
  for (genvar cause = 1; cause < NUM_COPY_CAUSES; cause++) begin : gen_copy_cause
    if (cause != COPY_CAUSE_CANCELLED) begin : gen_stop_cause
      cover property (@(posedge clk) disable iff (!rst_n)
        status_value_valid && status_value[1:0] == COPY_STATE_STOPPED &&
        status_value[7:4] == 4'(cause));
    end
  end
  cover property (@(posedge clk) disable iff (!rst_n)
    irq_taken[SIDE_E] && copy_irq_enable && brg_ectl_irq_vector == copy_vector);

  // Reset with traffic offered on a stream
  cover property (@(posedge clk) !rst_n && (ectl_brg_rx_valid || hctl_brg_rx_valid));

  for (genvar side = 0; side < NUM_SIDES; side++) begin : gen_side
    localparam int unsigned OTHER = NUM_SIDES - 1 - side;

    // Each window type for writes and reads (BAR 1, 2 and 4)
    for (genvar bar = 1; bar <= 4; bar++) begin : gen_bar
      if (bar != 3) begin : gen_window
        cover property (@(posedge clk) disable iff (!rst_n)
          rx_header[side] && is_write(rx_beat[side]) && rx_bar[side] == BAR_W'(bar));
        cover property (@(posedge clk) disable iff (!rst_n)
          rx_header[side] && is_read(rx_beat[side]) && rx_bar[side] == BAR_W'(bar));
      end
    end

    // Translated 3DW and 4DW headers
    cover property (@(posedge clk) disable iff (!rst_n)
      tx_header[side] && fmt_type(tx_beat[side]) == FMT_TYPE_MWR32);
    cover property (@(posedge clk) disable iff (!rst_n)
      tx_header[side] && fmt_type(tx_beat[side]) == FMT_TYPE_MWR64);
    cover property (@(posedge clk) disable iff (!rst_n)
      tx_header[side] && fmt_type(tx_beat[side]) == FMT_TYPE_MRD32);
    cover property (@(posedge clk) disable iff (!rst_n)
      tx_header[side] && fmt_type(tx_beat[side]) == FMT_TYPE_MRD64);

    // Each pair of ingress and egress max payload sizes on a forwarded write
    for (genvar ingress = 0; ingress < NUM_WRITE_SIZES; ingress++) begin : gen_ingress
      for (genvar egress = 0; egress < NUM_WRITE_SIZES; egress++) begin : gen_egress
        cover property (@(posedge clk) disable iff (!rst_n)
          tx_header[side] && is_write(tx_beat[side]) &&
          status[OTHER].max_payload == size_code_e'(ingress) &&
          status[side].max_payload == size_code_e'(egress));
      end
    end

    // Each egress max read request size on a forwarded read
    for (genvar size = 0; size < NUM_READ_SIZES; size++) begin : gen_read_size
      cover property (@(posedge clk) disable iff (!rst_n)
        tx_header[side] && is_read(tx_beat[side]) && status[side].max_read_request == size_code_e'(size));
    end

    // Reads of one byte, one DW and 4 KiB
    cover property (@(posedge clk) disable iff (!rst_n)
      rx_header[side] && is_read(rx_beat[side]) && rx_beat[side].data[9:0] == 10'd1 &&
      $onehot(rx_beat[side].data[35:32]));
    cover property (@(posedge clk) disable iff (!rst_n)
      rx_header[side] && is_read(rx_beat[side]) && rx_beat[side].data[9:0] == 10'd1 &&
      rx_beat[side].data[35:32] == 4'hF);
    cover property (@(posedge clk) disable iff (!rst_n)
      rx_header[side] && is_read(rx_beat[side]) && rx_beat[side].data[9:0] == 10'd0);

    // UR and CA completions, poisoned writes and nullified TLPs leaving TX
    cover property (@(posedge clk) disable iff (!rst_n)
      tx_header[side] && is_completion(tx_beat[side]) && tx_beat[side].data[47:45] == STATUS_UR);
    cover property (@(posedge clk) disable iff (!rst_n)
      tx_header[side] && is_completion(tx_beat[side]) && tx_beat[side].data[47:45] == STATUS_CA);
    cover property (@(posedge clk) disable iff (!rst_n)
      tx_header[side] && is_write(tx_beat[side]) && tx_beat[side].data[14]);
    cover property (@(posedge clk) disable iff (!rst_n) tx_last[side] && tx_beat[side].nullify);

    // Interrupts, a link going down, and an access in the first open cycle
    cover property (@(posedge clk) disable iff (!rst_n) irq_taken[side]);
    cover property (@(posedge clk) disable iff (!rst_n) link_up_q[side] && !status[side].link_up);
    cover property (@(posedge clk) disable iff (!rst_n) !ports_open_q && rx_header[side]);
  end

endmodule

bind gva_bridge gva_bridge_cover u_gva_bridge_cover (.*);
