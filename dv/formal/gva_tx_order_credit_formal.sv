// Credit proof harness of the TX orderer

module gva_tx_order_credit_formal
  import gva_pkg::*;
  import gva_tx_order_pkg::*;
(
    input logic             seal_txo_valid,
    input gva_beat_t        seal_txo_beat,
    input gva_desc_t        seal_txo_desc,
    input logic             copy_txo_valid,
    input gva_beat_t        copy_txo_beat,
    input gva_desc_t        copy_txo_desc,
    input logic             npt_txo_valid,
    input gva_desc_t        npt_txo_desc,
    input logic             cpb_txo_valid,
    input gva_beat_t        cpb_txo_beat,
    input gva_cpl_desc_t    cpb_txo_desc,
    input logic             rxp_txo_cpl_valid,
    input gva_local_cpl_t   rxp_txo_cpl,
    input logic             svc_txo_cpl_valid,
    input gva_local_cpl_t   svc_txo_cpl,
    input logic             svc_txo_irq_valid,
    input gva_irq_t         svc_txo_irq,
    input logic             ctl_txo_ready,
    input logic             ctl_txo_irq_ready,
    input gva_tx_credit_t   ctl_txo_credit,
    input gva_link_status_t ctl_txo_status
);

  localparam int unsigned RecordDw = 64;

  // Data credits of one TLP at the largest payload, 4 KiB
  localparam logic [DATA_CREDIT_W-1:0] TlpDataMost = 12'd256;

  typedef logic [HDR_CREDIT_W-1:0] header_count_t;
  typedef logic [DATA_CREDIT_W-1:0] data_count_t;

  localparam header_count_t HeaderHalf = header_count_t'(1 << (HDR_CREDIT_W - 1));
  localparam data_count_t DataHalf = data_count_t'(1 << (DATA_CREDIT_W - 1));

  // Credit types, headers and data apart
  localparam int unsigned HeaderTypes = 3;
  localparam int unsigned DataTypes = 2;
  localparam int unsigned HeaderPosted = 0;
  localparam int unsigned HeaderNp = 1;
  localparam int unsigned HeaderCpl = 2;
  localparam int unsigned DataPosted = 0;
  localparam int unsigned DataCpl = 1;

  // Credits that one TLP needs
  typedef struct packed {
    logic [HeaderTypes-1:0] header;
    logic [DataTypes-1:0]   data_used;
    data_count_t            data;
  } need_t;

  // Clock and reset
  // The clock toggles every solver step and every check is made in the low
  // half, as in the other harnesses of the orderer.
  logic clk;
  logic rst_n;
  logic sample;

  gva_formal_clock u_clock (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign sample = rst_n && !clk;

  // Unit under proof
  logic                txo_seal_ready;
  logic                txo_copy_ready;
  logic                txo_npt_ready;
  logic                txo_cpb_ready;
  logic                txo_rxp_cpl_ready;
  logic                txo_svc_cpl_ready;
  logic                txo_svc_irq_ready;
  logic                txo_ctl_valid;
  gva_beat_t           txo_ctl_beat;
  logic                txo_ctl_nullify;
  logic                txo_ctl_irq_valid;
  logic [VECTOR_W-1:0] txo_ctl_irq_vector;
  pnum_t               txo_pnum_done;
  gva_events_t         txo_svc_events;

  gva_tx_order #(
      .SIDE_IS_HOST(1'b0)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .seal_txo_valid       (seal_txo_valid),
      .seal_txo_beat        (seal_txo_beat),
      .seal_txo_desc        (seal_txo_desc),
      .txo_seal_ready       (txo_seal_ready),
      .copy_txo_valid       (copy_txo_valid),
      .copy_txo_beat        (copy_txo_beat),
      .copy_txo_desc        (copy_txo_desc),
      .txo_copy_ready       (txo_copy_ready),
      .npt_txo_valid        (npt_txo_valid),
      .npt_txo_desc         (npt_txo_desc),
      .txo_npt_ready        (txo_npt_ready),
      .cpb_txo_valid        (cpb_txo_valid),
      .cpb_txo_beat         (cpb_txo_beat),
      .cpb_txo_desc         (cpb_txo_desc),
      .txo_cpb_ready        (txo_cpb_ready),
      .rxp_txo_cpl_valid    (rxp_txo_cpl_valid),
      .rxp_txo_cpl          (rxp_txo_cpl),
      .txo_rxp_cpl_ready    (txo_rxp_cpl_ready),
      .svc_txo_cpl_valid    (svc_txo_cpl_valid),
      .svc_txo_cpl          (svc_txo_cpl),
      .txo_svc_cpl_ready    (txo_svc_cpl_ready),
      .svc_txo_irq_valid    (svc_txo_irq_valid),
      .svc_txo_irq          (svc_txo_irq),
      .txo_svc_irq_ready    (txo_svc_irq_ready),
      .txo_ctl_valid        (txo_ctl_valid),
      .txo_ctl_beat         (txo_ctl_beat),
      .txo_ctl_nullify      (txo_ctl_nullify),
      .ctl_txo_ready        (ctl_txo_ready),
      .txo_ctl_irq_valid    (txo_ctl_irq_valid),
      .txo_ctl_irq_vector   (txo_ctl_irq_vector),
      .ctl_txo_irq_ready    (ctl_txo_irq_ready),
      .ctl_txo_credit       (ctl_txo_credit),
      .ctl_txo_status       (ctl_txo_status),
      .txo_pnum_done        (txo_pnum_done),
      .txo_copy_meta_valid  (),
      .txo_copy_meta_tag    (),
      .txo_copy_meta_flushed(),
      .txo_svc_events       (txo_svc_events)
  );

  // Credit rule of the interface specification, written apart from the unit's own functions
  function automatic logic header_fits(header_count_t limit, header_count_t used);
    return header_count_t'(limit - used) <= HeaderHalf;
  endfunction

  function automatic logic data_fits(data_count_t limit, data_count_t used);
    return data_count_t'(limit - used) <= DataHalf;
  endfunction

  // Credits of a TLP, decoded from DW0 of its header
  // Data credits count 4-DW units, rounded up, and a length of zero means 1,024 DWs.
  function automatic need_t header_need(logic [31:0] dw0);
    need_t need;
    int unsigned length;
    logic with_data;
    logic request;
    length = (dw0[9:0] == '0) ? 1024 : int'(dw0[9:0]);
    with_data = dw0[30];
    request = (dw0[28:24] == 5'h00);
    need = '0;
    need.data = data_count_t'((length + 3) / 4);
    if (request && with_data) begin
      need.header[HeaderPosted]  = 1'b1;
      need.data_used[DataPosted] = 1'b1;
    end else if (request) begin
      need.header[HeaderNp] = 1'b1;
    end else if (dw0[28:24] == 5'h0A) begin
      need.header[HeaderCpl]  = 1'b1;
      need.data_used[DataCpl] = with_data;
    end
    if (need.data_used == '0) begin
      need.data = '0;
    end
    return need;
  endfunction

  // Port values by credit type
  header_count_t header_limit[HeaderTypes];
  header_count_t header_own[HeaderTypes];
  logic [HeaderTypes-1:0] header_infinite;
  data_count_t data_limit[DataTypes];
  data_count_t data_own[DataTypes];
  logic [DataTypes-1:0] data_infinite;
  gva_tx_credit_t credit_q;
  header_count_t header_limit_q[HeaderTypes];
  header_count_t header_own_q[HeaderTypes];
  logic [HeaderTypes-1:0] header_infinite_q;
  data_count_t data_limit_q[DataTypes];
  data_count_t data_own_q[DataTypes];
  logic [DataTypes-1:0] data_infinite_q;

  always_comb begin
    header_limit[HeaderPosted] = ctl_txo_credit.ph.limit;
    header_limit[HeaderNp] = ctl_txo_credit.nph.limit;
    header_limit[HeaderCpl] = ctl_txo_credit.cplh.limit;
    header_own[HeaderPosted] = ctl_txo_credit.ph.own_consumed;
    header_own[HeaderNp] = ctl_txo_credit.nph.own_consumed;
    header_own[HeaderCpl] = ctl_txo_credit.cplh.own_consumed;
    header_infinite = {ctl_txo_credit.cplh.infinite, ctl_txo_credit.nph.infinite,
        ctl_txo_credit.ph.infinite};
    data_limit[DataPosted] = ctl_txo_credit.pd.limit;
    data_limit[DataCpl] = ctl_txo_credit.cpld.limit;
    data_own[DataPosted] = ctl_txo_credit.pd.own_consumed;
    data_own[DataCpl] = ctl_txo_credit.cpld.own_consumed;
    data_infinite = {ctl_txo_credit.cpld.infinite, ctl_txo_credit.pd.infinite};

    header_limit_q[HeaderPosted] = credit_q.ph.limit;
    header_limit_q[HeaderNp] = credit_q.nph.limit;
    header_limit_q[HeaderCpl] = credit_q.cplh.limit;
    header_own_q[HeaderPosted] = credit_q.ph.own_consumed;
    header_own_q[HeaderNp] = credit_q.nph.own_consumed;
    header_own_q[HeaderCpl] = credit_q.cplh.own_consumed;
    header_infinite_q = {credit_q.cplh.infinite, credit_q.nph.infinite, credit_q.ph.infinite};
    data_limit_q[DataPosted] = credit_q.pd.limit;
    data_limit_q[DataCpl] = credit_q.cpld.limit;
    data_own_q[DataPosted] = credit_q.pd.own_consumed;
    data_own_q[DataCpl] = credit_q.cpld.own_consumed;
    data_infinite_q = {credit_q.cpld.infinite, credit_q.pd.infinite};
  end

  // Input framing
  logic seal_open_q;
  logic [5:0] seal_beats_q;
  logic [5:0] seal_expected_q;
  logic copy_open_q;
  logic [5:0] copy_beats_q;
  logic [5:0] copy_expected_q;
  logic seal_sop;
  logic copy_sop;
  logic [LENGTH_W:0] seal_length;
  logic [LENGTH_W:0] copy_length;
  logic [LENGTH_W+1:0] seal_end;
  logic [LENGTH_W+1:0] copy_end;
  logic [6:0] seal_beats;
  logic [6:0] copy_beats;
  logic cpb_open_q;
  logic [5:0] cpb_beats_q;
  logic [5:0] cpb_expected_q;
  logic [LENGTH_W:0] cpb_length;
  logic [6:0] cpb_beats;

  assign seal_sop = seal_txo_valid && !seal_open_q;
  assign copy_sop = copy_txo_valid && !copy_open_q;
  assign seal_length = full_length(seal_txo_desc.hdr.length_dw);
  assign copy_length = full_length(copy_txo_desc.hdr.length_dw);
  assign seal_end = (LENGTH_W + 2)'(seal_txo_desc.hdr.address[11:2]) +
      (LENGTH_W + 2)'(seal_length);
  assign copy_end = (LENGTH_W + 2)'(copy_txo_desc.hdr.address[11:2]) +
      (LENGTH_W + 2)'(copy_length);
  assign seal_beats = 7'((8'(seal_txo_desc.hdr.address[3:2]) + 8'(seal_length) + 8'd3) >> 2);
  assign copy_beats = 7'((8'(copy_txo_desc.hdr.address[3:2]) + 8'(copy_length) + 8'd3) >> 2);
  assign cpb_length = full_length(cpb_txo_desc.hdr.length_dw);
  assign cpb_beats = 7'((8'(cpb_txo_desc.hdr.lower_addr[3:2]) + 8'(cpb_length) + 8'd3) >> 2);

  // TX handshake
  logic port_up;
  logic port_up_q;
  logic tx_fire;
  logic tx_held_q;
  logic tx_first;
  logic tx_done;
  logic tx_charge;
  logic tx_sent;
  logic tlp_open_q;
  logic tlp_charged_q;
  logic tlp_present_q;
  need_t beat_need;
  need_t open_need_q;
  need_t done_need;
  need_t shown_need;

  assign port_up = ctl_txo_status.link_up;
  assign tx_fire = txo_ctl_valid && ctl_txo_ready;
  assign beat_need = header_need(txo_ctl_beat.data[31:0]);

  // A sop beat is first offered when it was not already waiting on TX
  assign tx_first = txo_ctl_valid && txo_ctl_beat.sop && !tx_held_q;

  // A TLP is taken with its last beat, unless that beat carries nullify
  assign tx_done = tx_fire && txo_ctl_beat.eop && !txo_ctl_beat.nullify &&
      (txo_ctl_beat.sop || tlp_open_q);
  assign done_need = txo_ctl_beat.sop ? beat_need : open_need_q;

  // Charge a taken TLP to the link of its sop beat
  // A TLP is sent when TX took its sop beat with link_up high, and it counts
  // on the present link only when link_up has stayed high since then.
  assign tx_sent = tx_done && (txo_ctl_beat.sop ? port_up : tlp_charged_q);
  assign tx_charge = tx_done && (txo_ctl_beat.sop || tlp_present_q);

  // Credits of the TLP that TX shows or has started on the present link
  always_comb begin
    shown_need = '0;
    if (txo_ctl_valid && txo_ctl_beat.sop && !(tx_fire && txo_ctl_beat.eop)) begin
      shown_need = beat_need;
    end else if (tlp_present_q && !(tx_fire && txo_ctl_beat.eop)) begin
      shown_need = open_need_q;
    end
  end

  // Credits taken since link up
  // The counts restart in every cycle in which the port link_up is low. A TLP
  // whose sop beat TX takes in such a cycle counts nowhere, and one whose sop
  // beat TX takes in the cycle in which link_up rises counts against the new
  // link. A TLP started before a fall never counts against the next link.
  header_count_t header_taken_q[HeaderTypes];
  header_count_t header_taken[HeaderTypes];
  header_count_t header_consumed[HeaderTypes];
  header_count_t header_used[HeaderTypes];
  data_count_t data_taken_q[DataTypes];
  data_count_t data_taken[DataTypes];
  data_count_t data_consumed[DataTypes];
  data_count_t data_used[DataTypes];

  always_comb begin
    for (int kind = 0; kind < HeaderTypes; kind++) begin
      header_taken[kind] = '0;
      if (port_up) begin
        header_taken[kind] = (port_up_q ? header_taken_q[kind] : '0) +
            header_count_t'(tx_charge && done_need.header[kind]);
      end
      header_consumed[kind] = header_taken[kind] + header_own[kind];
      header_used[kind] = header_consumed[kind] + header_count_t'(shown_need.header[kind]);
    end
    for (int kind = 0; kind < DataTypes; kind++) begin
      data_taken[kind] = '0;
      if (port_up) begin
        data_taken[kind] = (port_up_q ? data_taken_q[kind] : '0) +
            ((tx_charge && done_need.data_used[kind]) ? done_need.data : '0);
      end
      data_consumed[kind] = data_taken[kind] + data_own[kind];
      data_used[kind] = data_consumed[kind] + (shown_need.data_used[kind] ? shown_need.data : '0);
    end
  end

  // Controller
  // The controller commits at most one TLP of its own in a cycle, and raises
  // its own counts only when the credits cover that TLP after every TLP taken
  // on the link and the one that TX shows or has started there. The limits
  // only grow, and never run more than half the count space ahead of the
  // credits consumed, which leave out a TLP that may still end with nullify.
  // Each count starts afresh at link up, where the limits cover the TLP that
  // TX still holds, as the smallest initial credits of PCIe cover any one TLP.
  always_comb begin
    if (sample && port_up) begin
      for (int kind = 0; kind < HeaderTypes; kind++) begin
        header_count_t own_before;
        own_before = port_up_q ? header_own_q[kind] : '0;
        assume (header_count_t'(header_own[kind] - own_before) <= header_count_t'(1));
        assume ((header_own[kind] == own_before) || header_infinite[kind] ||
            header_fits(header_limit[kind], header_used[kind]));
        if (port_up_q) begin
          assume (header_infinite[kind] == header_infinite_q[kind]);
          assume ((header_limit[kind] == header_limit_q[kind]) ||
              ((header_count_t'(header_limit[kind] - header_limit_q[kind]) < HeaderHalf) &&
              header_fits(header_limit[kind], header_consumed[kind])));
        end else begin
          assume (header_fits(header_limit[kind], header_used[kind]) &&
              header_fits(header_limit[kind], header_consumed[kind]));
        end
      end
      for (int kind = 0; kind < DataTypes; kind++) begin
        data_count_t own_before;
        own_before = port_up_q ? data_own_q[kind] : '0;
        assume (data_count_t'(data_own[kind] - own_before) <= TlpDataMost);
        assume ((data_own[kind] == own_before) || data_infinite[kind] ||
            data_fits(data_limit[kind], data_used[kind]));
        if (port_up_q) begin
          assume (data_infinite[kind] == data_infinite_q[kind]);
          assume ((data_limit[kind] == data_limit_q[kind]) ||
              ((data_count_t'(data_limit[kind] - data_limit_q[kind]) < DataHalf) &&
              data_fits(data_limit[kind], data_consumed[kind])));
        end else begin
          assume (data_fits(data_limit[kind], data_used[kind]) &&
              data_fits(data_limit[kind], data_consumed[kind]));
        end
      end
    end
  end

  // Environment
  gva_link_status_t status_q;

  always_comb begin
    if (!rst_n) begin
      assume (!seal_txo_valid);
      assume (!copy_txo_valid);
      assume (!npt_txo_valid);
      assume (!cpb_txo_valid);
      assume (!rxp_txo_cpl_valid);
      assume (!svc_txo_cpl_valid);
      assume (!svc_txo_irq_valid);
    end
    if (sample) begin
      // Inbound posted stream: markers alone, payload by length
      if (seal_txo_valid) begin
        assume (seal_txo_beat.sop == !seal_open_q);
        assume (!seal_txo_beat.nullify || seal_txo_beat.eop);
      end
      if (seal_sop) begin
        assume (seal_txo_desc.marker == seal_txo_beat.eop);
        assume (!seal_txo_desc.internal);
        assume (!seal_txo_beat.nullify);
        assume (seal_length <= (LENGTH_W + 1)'(MAX_PAYLOAD_BYTES / 4));
        assume (seal_end <= (LENGTH_W + 2)'(1024));
      end
      if (seal_txo_valid && seal_open_q) begin
        assume (seal_txo_beat.nullify ||
            (seal_txo_beat.eop == (seal_beats_q + 1'b1 == seal_expected_q)));
      end

      // Engine writes: one record at most, last flag, payload by length
      if (copy_txo_valid) begin
        assume (copy_txo_beat.sop == !copy_open_q);
        assume (!copy_txo_beat.nullify);
      end
      if (copy_sop) begin
        assume (copy_txo_desc.internal);
        assume (copy_txo_desc.last);
        assume (!copy_txo_desc.marker);
        assume (copy_txo_desc.hdr.kind == KIND_MWR);
        assume (copy_length <= (LENGTH_W + 1)'(RecordDw));
        assume (copy_end <= (LENGTH_W + 2)'(1024));
        assume (!copy_txo_beat.eop);
      end
      if (copy_txo_valid && copy_open_q) begin
        assume (copy_txo_beat.eop == (copy_beats_q + 1'b1 == copy_expected_q));
      end

      // Completions of the buffer: payload by length from the lower address, never nullified
      if (cpb_txo_valid) begin
        assume (cpb_txo_beat.sop == !cpb_open_q);
        assume (!cpb_txo_beat.nullify);
      end
      if (cpb_txo_valid && !cpb_open_q) begin
        assume (cpb_txo_beat.eop == !cpb_txo_desc.hdr.with_data);
        assume (cpb_length <= (LENGTH_W + 1)'(MAX_PAYLOAD_BYTES / 4));
      end
      if (cpb_txo_valid && cpb_open_q) begin
        assume (cpb_txo_beat.eop == (cpb_beats_q + 1'b1 == cpb_expected_q));
      end

      // Local completions carry 1 or 2 DWs
      if (rxp_txo_cpl_valid && rxp_txo_cpl.hdr.with_data) begin
        assume ((rxp_txo_cpl.hdr.length_dw == 10'd1) || (rxp_txo_cpl.hdr.length_dw == 10'd2));
      end
      if (svc_txo_cpl_valid && svc_txo_cpl.hdr.with_data) begin
        assume ((svc_txo_cpl.hdr.length_dw == 10'd1) || (svc_txo_cpl.hdr.length_dw == 10'd2));
      end

      // Payload size changes only while the link is down
      assume (ctl_txo_status.max_payload <= SIZE_4096);
      if (ctl_txo_status.link_up && status_q.link_up) begin
        assume (ctl_txo_status.max_payload == status_q.max_payload);
      end
    end
  end

  // Track framing, the TX handshake and the counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q        <= '0;
      credit_q        <= '0;
      port_up_q       <= 1'b0;
      tx_held_q       <= 1'b0;
      tlp_open_q      <= 1'b0;
      tlp_charged_q   <= 1'b0;
      tlp_present_q   <= 1'b0;
      open_need_q     <= '0;
      seal_open_q     <= 1'b0;
      seal_beats_q    <= '0;
      seal_expected_q <= '0;
      copy_open_q     <= 1'b0;
      copy_beats_q    <= '0;
      copy_expected_q <= '0;
      cpb_open_q      <= 1'b0;
      cpb_beats_q     <= '0;
      cpb_expected_q  <= '0;
      for (int kind = 0; kind < HeaderTypes; kind++) begin
        header_taken_q[kind] <= '0;
      end
      for (int kind = 0; kind < DataTypes; kind++) begin
        data_taken_q[kind] <= '0;
      end
    end else begin
      status_q  <= ctl_txo_status;
      credit_q  <= ctl_txo_credit;
      port_up_q <= port_up;
      tx_held_q <= txo_ctl_valid && !ctl_txo_ready;
      for (int kind = 0; kind < HeaderTypes; kind++) begin
        header_taken_q[kind] <= header_taken[kind];
      end
      for (int kind = 0; kind < DataTypes; kind++) begin
        data_taken_q[kind] <= data_taken[kind];
      end

      // Follow the TLP that TX has started, and the link it counts against
      if (tx_fire && txo_ctl_beat.sop) begin
        tlp_open_q    <= !txo_ctl_beat.eop;
        tlp_charged_q <= !txo_ctl_beat.eop && port_up;
        tlp_present_q <= !txo_ctl_beat.eop && port_up;
        open_need_q   <= beat_need;
      end else if (tx_fire && txo_ctl_beat.eop) begin
        tlp_open_q    <= 1'b0;
        tlp_charged_q <= 1'b0;
        tlp_present_q <= 1'b0;
      end else if (!port_up) begin
        tlp_present_q <= 1'b0;
      end

      // Frame the posted, engine and completion streams
      if (cpb_txo_valid && txo_cpb_ready) begin
        if (!cpb_open_q) begin
          cpb_open_q     <= !cpb_txo_beat.eop;
          cpb_beats_q    <= '0;
          cpb_expected_q <= 6'(cpb_beats);
        end else begin
          cpb_beats_q <= cpb_beats_q + 1'b1;
          if (cpb_txo_beat.eop) begin
            cpb_open_q <= 1'b0;
          end
        end
      end
      if (seal_txo_valid && txo_seal_ready) begin
        if (!seal_open_q) begin
          seal_open_q     <= !seal_txo_beat.eop;
          seal_beats_q    <= '0;
          seal_expected_q <= 6'(seal_beats);
        end else begin
          seal_beats_q <= seal_beats_q + 1'b1;
          if (seal_txo_beat.eop) begin
            seal_open_q <= 1'b0;
          end
        end
      end
      if (copy_txo_valid && txo_copy_ready) begin
        if (!copy_open_q) begin
          copy_open_q     <= 1'b1;
          copy_beats_q    <= '0;
          copy_expected_q <= 6'(copy_beats);
        end else begin
          copy_beats_q <= copy_beats_q + 1'b1;
          if (copy_txo_beat.eop) begin
            copy_open_q <= 1'b0;
          end
        end
      end
    end
  end

  // Every TLP that is sent fitted its credits when TX first showed its sop beat
  // The fit takes the limits and own counts of the cycle before, which the
  // unit has seen by then, and is judged for TLPs that the link was up for in
  // that cycle. A TLP that ends with nullify, or whose sop beat TX takes while
  // link_up is low, is not sent and needs no credit.
  logic tx_checked;
  logic [4:0] short_now;
  logic [4:0] short_q;
  logic [4:0] short_sent;

  assign tx_checked = tx_first && port_up_q;

  always_comb begin
    short_now = '0;
    if (tx_checked) begin
      short_now[0] = beat_need.header[HeaderPosted] && !header_infinite_q[HeaderPosted] &&
          !header_fits(header_limit_q[HeaderPosted], header_taken_q[HeaderPosted] +
          header_own_q[HeaderPosted] + 1'b1);
      short_now[1] = beat_need.data_used[DataPosted] && !data_infinite_q[DataPosted] &&
          !data_fits(data_limit_q[DataPosted], data_taken_q[DataPosted] +
          data_own_q[DataPosted] + beat_need.data);
      short_now[2] = beat_need.header[HeaderNp] && !header_infinite_q[HeaderNp] &&
          !header_fits(header_limit_q[HeaderNp], header_taken_q[HeaderNp] +
          header_own_q[HeaderNp] + 1'b1);
      short_now[3] = beat_need.header[HeaderCpl] && !header_infinite_q[HeaderCpl] &&
          !header_fits(header_limit_q[HeaderCpl], header_taken_q[HeaderCpl] +
          header_own_q[HeaderCpl] + 1'b1);
      short_now[4] = beat_need.data_used[DataCpl] && !data_infinite_q[DataCpl] &&
          !data_fits(data_limit_q[DataCpl], data_taken_q[DataCpl] + data_own_q[DataCpl] +
          beat_need.data);
    end
  end

  // Keep the result of the first offer until the TLP is taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      short_q <= '0;
    end else if (tx_first) begin
      short_q <= short_now;
    end
  end

  assign short_sent = tx_sent ? (tx_first ? short_now : short_q) : '0;

  always_comb begin
    if (sample) begin
      posted_header_a : assert (!short_sent[0]);
      posted_data_a : assert (!short_sent[1]);
      read_header_a : assert (!short_sent[2]);
      completion_header_a : assert (!short_sent[3]);
      completion_data_a : assert (!short_sent[4]);
    end
  end

  // TX framing
  // A beat without sop is offered only inside a TLP that TX has started and a
  // sop beat only outside one, so every started TLP ends with one last beat.
  always_comb begin
    if (sample) begin
      frame_start_a : assert (!(txo_ctl_valid && !tlp_open_q) || txo_ctl_beat.sop);
      frame_inside_a : assert (!(txo_ctl_valid && tlp_open_q) || !txo_ctl_beat.sop);
    end
  end

  // Induction invariants
  // k-induction needs the counts of the unit tied to those of the harness.
  // The unit charges a TLP at its grant, so its counts hold the TLPs taken
  // since link up and every TLP granted and not yet taken, less one that will
  // end with nullify or that TX started before the link came up. Each of
  // these holds in every reachable state, so the bmc task checks them from
  // reset as well.
  localparam int unsigned DescDepth = 4;

  logic port_up_qq;
  logic stage_header;
  logic out_header;
  logic front_doomed;
  logic front_charged;
  logic newest_eop;
  logic front_fitted;
  need_t stage_need;
  need_t out_need;
  need_t front_need;
  need_t newest_need;
  header_count_t pending_header[HeaderTypes];
  data_count_t pending_data[DataTypes];
  header_count_t unit_header[HeaderTypes];
  data_count_t unit_data[DataTypes];

  logic active_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_up_qq    <= 1'b0;
      active_seen_q <= 1'b0;
    end else begin
      port_up_qq    <= port_up_q;
      active_seen_q <= 1'b1;
    end
  end

  // TLPs granted and not yet taken
  // A TLP whose last beat in the output path carries nullify, or that a
  // pending abort beat will end, is no longer charged. A read header that
  // went back to its queue stays charged until its refund in the next cycle.
  assign stage_header = u_dut.stage_valid_q && u_dut.stage_q.sop;
  assign out_header = (u_dut.out_valid_q || u_dut.out_wait_q) && u_dut.out_sop_q;
  assign stage_need = stage_header ? header_need(u_dut.stage_q.data[31:0]) : '0;
  assign out_need = out_header ? header_need(u_dut.out_data_q[31:0]) : '0;
  assign front_need = tlp_open_q ? open_need_q : out_need;
  assign front_charged = tlp_open_q ? tlp_present_q : out_header;
  assign front_doomed = (u_dut.stage_valid_q && u_dut.stage_q.nullify) ||
      (u_dut.out_valid_q && u_dut.out_nullify_q) || u_dut.abort_pending_q;
  assign front_fitted = port_up_q && !front_doomed && (short_q == '0) &&
      ((tx_held_q && u_dut.out_sop_q) || tlp_present_q);
  assign newest_eop = u_dut.stage_valid_q ? u_dut.stage_q.eop : u_dut.abort_pending_q ||
      ((u_dut.out_valid_q || u_dut.out_wait_q) ? u_dut.out_eop_q : !tlp_open_q);
  assign newest_need = stage_header ? stage_need : (tlp_open_q || out_header) ? front_need : '0;

  always_comb begin
    for (int kind = 0; kind < HeaderTypes; kind++) begin
      pending_header[kind] = header_count_t'(stage_need.header[kind]) +
          header_count_t'(front_charged && front_need.header[kind] && !front_doomed) +
          header_count_t'((kind == HeaderNp) && u_dut.np_return_q);
    end
    for (int kind = 0; kind < DataTypes; kind++) begin
      pending_data[kind] = (stage_need.data_used[kind] ? stage_need.data : '0) +
          ((front_charged && front_need.data_used[kind] && !front_doomed) ?
          front_need.data : '0);
    end
    unit_header[HeaderPosted] = u_dut.consumed_ph_q;
    unit_header[HeaderNp] = u_dut.consumed_nph_q;
    unit_header[HeaderCpl] = u_dut.consumed_cplh_q;
    unit_data[DataPosted] = u_dut.consumed_pd_q;
    unit_data[DataCpl] = u_dut.consumed_cpld_q;
  end

  // Posted descriptor queue, oldest first
  logic [2:0] desc_count;
  logic [DescDepth-1:0] desc_valid;
  gva_txo_posted_entry_t desc_entry[DescDepth];

  assign desc_count = u_dut.u_posted.desc_write_q - u_dut.u_posted.desc_read_q;

  always_comb begin
    for (int position = 0; position < DescDepth; position++) begin
      logic [1:0] index;
      index = 2'(u_dut.u_posted.desc_read_q) + 2'(position);
      desc_valid[position] = (3'(position) < desc_count);
      desc_entry[position] = u_dut.u_posted.entry_q[index];
    end
  end

  // Class of a header in the issue stage and in the output register
  function automatic logic class_matches(need_t need, logic [1:0] class_code);
    unique case (class_code)
      2'd0: return need.header[HeaderPosted];
      2'd1: return need.header[HeaderCpl];
      2'd2: return need.header[HeaderNp];
      default: return 1'b0;
    endcase
  endfunction

  // Credits that a TLP of the unit can need
  function automatic logic need_ok(need_t need);
    logic [DataTypes-1:0] data_kinds;
    data_kinds = need.header[HeaderPosted] ? 2'b01 : need.header[HeaderCpl] ? 2'b10 : 2'b00;
    return (need.header != '0) && ((need.header & (need.header - 1'b1)) == '0) &&
        ((need.data_used & ~data_kinds) == '0) &&
        (need.header[HeaderCpl] || (need.data_used == data_kinds)) &&
        ((need.data_used == '0) ? (need.data == '0) :
        ((need.data != '0) && (need.data <= TlpDataMost)));
  endfunction

  // A read or a completion without data is the only TLP of one beat
  function automatic logic one_beat(need_t need);
    return need.header[HeaderNp] || (need.header[HeaderCpl] && !need.data_used[DataCpl]);
  endfunction

  always_comb begin
    if (sample) begin
      // Link, credit and handshake state
      active_a : assert (u_dut.active_q == active_seen_q);
      link_a : assert (u_dut.link_up_q == port_up_q);
      link_prev_a : assert (u_dut.link_up_prev_q == port_up_qq);
      credit_a : assert (u_dut.credit_q == credit_q);
      payload_a : assert (u_dut.max_payload_q == status_q.max_payload);
      status_a : assert (status_q.link_up == port_up_q);
      open_a : assert (tlp_open_q == u_dut.tx_open_q);
      open_need_a : assert (!tlp_open_q || need_ok(open_need_q));
      charged_a : assert (tlp_open_q || !tlp_charged_q);
      present_a : assert (!tlp_present_q || (tlp_charged_q && port_up_q));
      old_open_a : assert (!(tlp_open_q && !tlp_present_q) || (port_up_qq && !port_up_q) ||
          u_dut.abort_pending_q || (u_dut.out_valid_q && u_dut.out_eop_q));
      held_a : assert (!tx_held_q || u_dut.out_valid_q);
      wait_a : assert (!u_dut.out_wait_q || (!u_dut.out_valid_q && u_dut.out_sop_q));
      out_sequence_a : assert (!(u_dut.out_valid_q || u_dut.out_wait_q) ||
          (u_dut.out_sop_q == !tlp_open_q) || (u_dut.out_nullify_q && !u_dut.out_sop_q));
      stage_sequence_a : assert (!(port_up_q && u_dut.stage_valid_q) || (u_dut.stage_q.sop ==
          (u_dut.abort_pending_q || ((u_dut.out_valid_q || u_dut.out_wait_q) ?
          u_dut.out_eop_q : !tlp_open_q))));
      abort_front_a : assert (!u_dut.abort_pending_q || (u_dut.out_valid_q ? !u_dut.out_eop_q :
          (!u_dut.out_wait_q && tlp_open_q)));

      // Headers in the output path
      stage_ram_a : assert (!(u_dut.stage_valid_q && u_dut.stage_q.from_ram) || !u_dut.stage_q.sop);
      stage_class_a : assert (!stage_header || class_matches(stage_need, u_dut.stage_class_q));
      out_class_a : assert (!out_header || class_matches(out_need, u_dut.out_class_q));
      stage_nullify_a : assert (!(u_dut.stage_valid_q && u_dut.stage_q.nullify) ||
          (u_dut.stage_q.eop && !u_dut.stage_q.sop));
      out_nullify_a : assert (!((u_dut.out_valid_q || u_dut.out_wait_q) && u_dut.out_nullify_q) ||
          (u_dut.out_eop_q && !u_dut.out_sop_q));
      stage_one_beat_a : assert (!stage_header || (u_dut.stage_q.eop == one_beat(stage_need)));
      out_one_beat_a : assert (!out_header || (u_dut.out_eop_q == one_beat(out_need)));
      stage_np_a : assert (!u_dut.stage_valid_q ||
          (u_dut.stage_np_q == (stage_header && stage_need.header[HeaderNp])));
      out_np_a : assert (!(u_dut.out_valid_q || u_dut.out_wait_q) ||
          (u_dut.out_np_q == (out_header && out_need.header[HeaderNp])));

      // Read header claim and its return
      np_claim_a : assert (u_dut.np_claim_q == ((u_dut.stage_valid_q && u_dut.stage_np_q) ||
          u_dut.np_return_q));
      np_return_a : assert (!u_dut.np_return_q || !(u_dut.stage_valid_q && u_dut.stage_np_q));
      np_claim_head_a : assert (!u_dut.np_claim_q || u_dut.u_np.head_valid_q);

      // Counts of the unit
      for (int kind = 0; kind < HeaderTypes; kind++) begin
        if (!(port_up_qq && !port_up_q)) begin
          assert (unit_header[kind] == header_taken_q[kind] + pending_header[kind]);
        end
        if (port_up_q && !header_infinite_q[kind]) begin
          assert (header_fits(header_limit_q[kind], header_taken_q[kind] + header_own_q[kind]));
        end
      end
      for (int kind = 0; kind < HeaderTypes; kind++) begin
        if (front_fitted && front_need.header[kind] && !header_infinite_q[kind]) begin
          assert (header_fits(header_limit_q[kind], header_taken_q[kind] + header_own_q[kind] +
              1'b1));
        end
      end
      for (int kind = 0; kind < DataTypes; kind++) begin
        if (front_fitted && front_need.data_used[kind] && !data_infinite_q[kind]) begin
          assert (data_fits(data_limit_q[kind], data_taken_q[kind] + data_own_q[kind] +
              front_need.data));
        end
      end
      for (int kind = 0; kind < DataTypes; kind++) begin
        if (!(port_up_qq && !port_up_q)) begin
          assert (unit_data[kind] == data_taken_q[kind] + pending_data[kind]);
        end
        if (port_up_q && !data_infinite_q[kind]) begin
          assert (data_fits(data_limit_q[kind], data_taken_q[kind] + data_own_q[kind]));
        end
      end

      // Input framing and the posted queue
      desc_count_a : assert (desc_count <= 3'(DescDepth));
      framing_a : assert (u_dut.u_posted.gen_merge.owner_open_q ==
          (u_dut.u_posted.in_open_q || u_dut.u_posted.in_drop_q));
      framing_one_a : assert (!(u_dut.u_posted.in_open_q && u_dut.u_posted.in_drop_q));
      seal_open_a : assert (seal_open_q == (u_dut.u_posted.gen_merge.owner_open_q &&
          !u_dut.u_posted.gen_merge.owner_local_q));
      copy_open_a : assert (copy_open_q == (u_dut.u_posted.gen_merge.owner_open_q &&
          u_dut.u_posted.gen_merge.owner_local_q));
      cpb_open_a : assert (cpb_open_q == u_dut.cpb_open_q);
      in_slot_a : assert (!u_dut.u_posted.in_open_q || ((desc_count != '0) &&
          (u_dut.u_posted.in_index_q == 2'(u_dut.u_posted.desc_write_q - 1'b1)) &&
          !u_dut.u_posted.tail_valid_q[u_dut.u_posted.in_index_q] &&
          !u_dut.u_posted.entry_q[u_dut.u_posted.in_index_q].retire_only));
      piece_tail_a : assert (!(u_dut.u_posted.piece_ready_q ||
          (u_dut.u_posted.piece_offset_q != '0)) || (desc_valid[0] &&
          u_dut.u_posted.head_tail_valid && !u_dut.u_posted.head_tail_nullify &&
          !u_dut.u_posted.head.retire_only));
      stream_idle_a : assert (!(port_up_q && port_up_qq) ||
          ((u_dut.stream_q == 2'd0) == newest_eop));
      stream_a : assert ((u_dut.stream_q == 2'd1) == u_dut.u_posted.streaming_q);
      streaming_head_a : assert (!u_dut.u_posted.streaming_q || desc_valid[0]);
      streaming_retire_a : assert (!u_dut.u_posted.streaming_q ||
          !u_dut.u_posted.head.retire_only);
      piece_head_a : assert (!u_dut.u_posted.piece_ready_q ||
          (desc_valid[0] && u_dut.u_posted.head.split));
      piece_offset_a : assert (!port_up_q || (u_dut.u_posted.piece_offset_q == '0) ||
          (desc_valid[0] && u_dut.u_posted.head.split && (u_dut.u_posted.piece_offset_q <
          full_length(u_dut.u_posted.head.req.length_dw))));
      piece_exact_a : assert (!(port_up_q && u_dut.u_posted.piece_ready_q) ||
          ((u_dut.u_posted.piece_length_q == u_dut.u_posted.piece_length) &&
          (u_dut.u_posted.piece_final_q == u_dut.u_posted.piece_final)));
      for (int position = 0; position < DescDepth; position++) begin
        assert (!(port_up_q && desc_valid[position]) || ((desc_entry[position].split ==
            (full_length(desc_entry[position].req.length_dw) >
            payload_limit_dw(u_dut.max_payload_q))) &&
            (full_length(desc_entry[position].req.length_dw) <=
            (LENGTH_W + 1)'(MAX_PAYLOAD_BYTES / 4))));
      end
      piece_stream_a : assert (!(u_dut.u_posted.streaming_q && u_dut.u_posted.head.split) ||
          u_dut.u_posted.piece_ready_q);

      // Posted entries charge their length, and a streamed write is the newest TLP
      for (int position = 0; position < DescDepth; position++) begin
        assert (!desc_valid[position] || (desc_entry[position].data_credits ==
            data_count_t'((full_length(desc_entry[position].req.length_dw) + 3) >> 2)));
      end
      stream_posted_a : assert (!((u_dut.stream_q == 2'd1) && !u_dut.u_posted.head.split) ||
          (newest_need.header[HeaderPosted] &&
          (newest_need.data == u_dut.u_posted.head.data_credits)));

      // A TLP that did not fit when first offered is not sent
      short_doomed_a : assert (!((short_q != '0) && ((tx_held_q && u_dut.out_sop_q) ||
          tlp_charged_q)) || front_doomed);
    end
  end

  // Reach
  logic relink_taken_q;
  logic waited_q;
  logic read_returned_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      relink_taken_q  <= 1'b0;
      waited_q        <= 1'b0;
      read_returned_q <= 1'b0;
    end else begin
      if (tx_charge && port_up && !port_up_q) begin
        relink_taken_q <= 1'b1;
      end
      waited_q <= u_dut.out_wait_q;
      if (!port_up || (tx_first && beat_need.header[HeaderNp])) begin
        read_returned_q <= 1'b0;
      end else if (u_dut.np_return) begin
        read_returned_q <= 1'b1;
      end
    end
  end

  // Read headers never wait for credits
  // A read header that no longer fits at the recheck goes back to its queue, so
  // that the posted writes and completions behind it can pass.
  always_comb begin
    if (sample) begin
      read_wait_a : assert (!(u_dut.out_wait_q && (u_dut.out_class_q == 2'd2)));
      read_waited_a : assert (!(tx_first && waited_q && beat_need.header[HeaderNp]));
    end
  end

  always_comb begin
    if (sample) begin
      last_credit_c : cover (tx_checked && (credit_q.cplh.own_consumed != '0) &&
          !credit_q.cplh.infinite && beat_need.header[HeaderCpl] &&
          (header_count_t'(credit_q.cplh.limit - header_taken_q[HeaderCpl] -
          credit_q.cplh.own_consumed) == 8'd1));
      waited_c : cover (tx_checked && waited_q);
      relink_taken_c : cover (relink_taken_q && tx_checked);
      read_passed_c : cover (read_returned_q && tx_first && !beat_need.header[HeaderNp]);
    end
  end

endmodule
