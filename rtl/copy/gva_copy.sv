// Descriptor-ring copy engine
module gva_copy
  import gva_pkg::*;
  import gva_seal_pkg::*;
  import gva_copy_pkg::*;
#(
    parameter string RAM_MACRO = "fakeregfile_32x46"
) (
    input logic clk,
    input logic rst_n,

    // Registers forwarded by svc(E)
    input  logic                svc_copy_valid,
    input  gva_sec_req_t        svc_copy_req,
    output logic                copy_svc_rsp_valid,
    output logic         [31:0] copy_svc_rdata,

    // Link status and the inbound flow's posted number
    input gva_link_status_t ectl_copy_status,
    input logic             hctl_copy_link_up,
    input pnum_t            rxp_copy_pnum,

    // Internal input of rx_parse(E) and its refusals
    output logic      copy_rxp_valid,
    output gva_beat_t copy_rxp_beat,
    input  logic      rxp_copy_ready,
    input  logic      rxp_copy_refuse_valid,
    input  copy_tag_t rxp_copy_refuse_tag,
    input  verdict_e  rxp_copy_refuse_verdict,
    input  logic      rxp_copy_refuse_write,

    // Enclave reads through the inbound read path
    output logic          copy_npt_valid,
    output gva_desc_t     copy_npt_desc,
    input  logic          npt_copy_ready,
    input  logic          cpb_copy_valid,
    input  gva_beat_t     cpb_copy_beat,
    input  gva_cpl_desc_t cpb_copy_desc,
    output logic          copy_cpb_ready,

    // Fill completions of the outbound read path
    input  logic          cpb_copy_fill_valid,
    input  gva_beat_t     cpb_copy_fill_beat,
    input  gva_cpl_desc_t cpb_copy_fill_desc,
    output logic          copy_cpb_fill_ready,

    // Outcomes of the outbound stage and metadata reports of tx_order(H)
    input logic          seal_copy_outcome_valid,
    input copy_tag_t     seal_copy_outcome_tag,
    input copy_outcome_e seal_copy_outcome,
    input logic          txo_copy_meta_valid,
    input copy_tag_t     txo_copy_meta_tag,
    input logic          txo_copy_meta_flushed,

    // Internal posted input of tx_order(E)
    output logic      copy_txo_valid,
    output gva_beat_t copy_txo_beat,
    output gva_desc_t copy_txo_desc,
    input  logic      txo_copy_ready,

    // Counter events and interrupt
    output copy_events_t                copy_svc_events,
    output logic                        copy_svc_irq,
    output logic         [VECTOR_W-1:0] copy_svc_irq_vector
);

  // Settings
  logic              [             ADDR_W-1:2] ring_base;
  logic              [                    3:0] ring_log2;
  copy_index_t                                 producer;
  logic                                        enable;
  logic                                        irq_enable;
  logic              [           VECTOR_W-1:0] vector;
  logic                                        consumer_write;
  copy_index_t                                 consumer_value;
  logic                                        error_clear;
  copy_state_e                                 state;
  copy_cause_e                                 stop_cause;
  copy_index_t                                 stop_index;
  copy_index_t                                 consumer;

  // Fetch
  logic                                        fetch_valid;
  logic              [             ADDR_W-1:2] fetch_address;
  logic              [           LENGTH_W-1:0] fetch_length_dw;
  logic                                        fetch_ready;
  logic                                        fetch_wanted;
  copy_slot_t                                  fetch_slot;
  logic                                        fetch_start_valid;
  copy_slot_t                                  fetch_start_slot;
  copy_slot_t                                  fetch_error_slot;
  logic                                        fetch_beat_valid;
  logic              [             DATA_W-1:0] fetch_beat_data;
  logic                                        fetch_beat_eop;
  logic                                        fetch_error_valid;
  copy_cause_e                                 fetch_error_cause;

  // Descriptor address RAMs
  logic                                        issue_ram_write;
  copy_slot_t                                  issue_ram_write_slot;
  logic              [             ADDR_W-1:0] issue_ram_write_data;
  logic                                        issue_ram_read;
  copy_slot_t                                  issue_ram_read_slot;
  logic              [             ADDR_W-1:0] issue_ram_data;
  logic                                        path_ram_write;
  copy_slot_t                                  path_ram_write_slot;
  logic              [             ADDR_W-1:0] path_ram_write_data;
  logic                                        spill_ram_read;
  logic                                        spill_ram_claim;
  copy_slot_t                                  spill_ram_slot;
  logic                                        fill_ram_read;
  copy_slot_t                                  fill_ram_slot;
  logic              [             ADDR_W-1:0] path_ram_data;

  // Slots and issue
  copy_records_t                               slot_length          [COPY_SLOTS];
  logic              [COPY_PAGE_RECORDS_W-1:0] slot_page_start      [COPY_SLOTS];
  copy_slot_view_t                             slot_view            [COPY_SLOTS];
  logic                                        slot_idle            [COPY_SLOTS];
  copy_cause_e                                 slot_fail_cause      [COPY_SLOTS];
  copy_records_t                               slot_fail_record     [COPY_SLOTS];
  logic              [          COPY_SPAN-1:0] slot_tags            [COPY_SLOTS];
  logic                                        fail_seen;
  logic                                        record_spilled;
  logic                                        record_filled;
  logic                                        descriptor_failed;
  logic                                        issue_go;
  copy_slot_t                                  issue_slot;
  copy_tag_kind_e                              issue_kind;
  logic                                        issue_busy;
  logic                                        issue_fire;
  copy_slot_t                                  issue_fire_slot;
  copy_low_t                                   issue_low;
  logic              [                    4:0] issue_count;
  copy_account_t                               start_account;
  copy_account_t                               spill_account;
  copy_account_t                               fill_write_account;
  copy_account_t                               fill_abort_account;
  logic                                        retire_valid;
  copy_slot_t                                  retire_slot;
  logic                                        flush;
  logic                                        fill_read_valid;
  logic              [             DATA_W-1:0] fill_read_header;
  logic                                        fill_read_ready;

  // Status writes
  logic                                        status_valid;
  logic              [             ADDR_W-1:2] status_address;
  copy_status_word_t                           status_data;
  logic                                        status_ready;
  logic                                        status_done;

  gva_copy_regs u_regs (
      .clk               (clk),
      .rst_n             (rst_n),
      .svc_copy_valid    (svc_copy_valid),
      .svc_copy_req      (svc_copy_req),
      .copy_svc_rsp_valid(copy_svc_rsp_valid),
      .copy_svc_rdata    (copy_svc_rdata),
      .state             (state),
      .stop_cause        (stop_cause),
      .stop_index        (stop_index),
      .consumer          (consumer),
      .ring_base         (ring_base),
      .ring_log2         (ring_log2),
      .producer          (producer),
      .enable            (enable),
      .irq_enable        (irq_enable),
      .vector            (vector),
      .consumer_write    (consumer_write),
      .consumer_value    (consumer_value),
      .error_clear       (error_clear)
  );

  gva_copy_ring u_ring (
      .clk              (clk),
      .rst_n            (rst_n),
      .ring_base        (ring_base),
      .ring_log2        (ring_log2),
      .producer         (producer),
      .enable           (enable),
      .irq_enable       (irq_enable),
      .consumer_write   (consumer_write),
      .consumer_value   (consumer_value),
      .error_clear      (error_clear),
      .enclave_link_up  (ectl_copy_status.link_up),
      .bus_master_enable(ectl_copy_status.bus_master_enable),
      .state            (state),
      .stop_cause       (stop_cause),
      .stop_index       (stop_index),
      .consumer         (consumer),
      .fetch_valid      (fetch_valid),
      .fetch_wanted     (fetch_wanted),
      .fetch_address    (fetch_address),
      .fetch_length_dw  (fetch_length_dw),
      .fetch_ready      (fetch_ready),
      .fetch_slot       (fetch_slot),
      .fetch_start_valid(fetch_start_valid),
      .fetch_start_slot (fetch_start_slot),
      .fetch_beat_valid (fetch_beat_valid),
      .fetch_beat_data  (fetch_beat_data),
      .fetch_beat_eop   (fetch_beat_eop),
      .fetch_error_valid(fetch_error_valid),
      .fetch_error_cause(fetch_error_cause),
      .fetch_error_slot (fetch_error_slot),
      .issue_ram_write  (issue_ram_write),
      .issue_ram_slot   (issue_ram_write_slot),
      .issue_ram_data   (issue_ram_write_data),
      .path_ram_write   (path_ram_write),
      .path_ram_slot    (path_ram_write_slot),
      .path_ram_data    (path_ram_write_data),
      .slot_length      (slot_length),
      .slot_page_start  (slot_page_start),
      .slot_view        (slot_view),
      .slot_idle        (slot_idle),
      .slot_fail_cause  (slot_fail_cause),
      .slot_fail_record (slot_fail_record),
      .fail_seen        (fail_seen),
      .issue_go         (issue_go),
      .issue_slot       (issue_slot),
      .issue_kind       (issue_kind),
      .issue_busy       (issue_busy),
      .issue_fire       (issue_fire),
      .issue_count      (issue_count),
      .start_account    (start_account),
      .status_valid     (status_valid),
      .status_address   (status_address),
      .status_data      (status_data),
      .status_ready     (status_ready),
      .status_done      (status_done),
      .retire_valid     (retire_valid),
      .retire_slot      (retire_slot),
      .flush            (flush),
      .descriptor_failed(descriptor_failed),
      .irq              (copy_svc_irq)
  );

  gva_copy_slots u_slots (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .rxp_copy_refuse_valid  (rxp_copy_refuse_valid),
      .rxp_copy_refuse_tag    (rxp_copy_refuse_tag),
      .rxp_copy_refuse_verdict(rxp_copy_refuse_verdict),
      .rxp_copy_refuse_write  (rxp_copy_refuse_write),
      .seal_copy_outcome_valid(seal_copy_outcome_valid),
      .seal_copy_outcome_tag  (seal_copy_outcome_tag),
      .seal_copy_outcome      (seal_copy_outcome),
      .txo_copy_meta_valid    (txo_copy_meta_valid),
      .txo_copy_meta_tag      (txo_copy_meta_tag),
      .txo_copy_meta_flushed  (txo_copy_meta_flushed),
      .spill_account          (spill_account),
      .fill_write_account     (fill_write_account),
      .fill_abort_account     (fill_abort_account),
      .start_account          (start_account),
      .issue_fire             (issue_fire),
      .issue_slot             (issue_fire_slot),
      .issue_low              (issue_low),
      .issue_count            (issue_count),
      .retire_valid           (retire_valid),
      .retire_slot            (retire_slot),
      .flush                  (flush),
      .slot_length            (slot_length),
      .slot_page_start        (slot_page_start),
      .slot_view              (slot_view),
      .slot_idle              (slot_idle),
      .slot_fail_cause        (slot_fail_cause),
      .slot_fail_record       (slot_fail_record),
      .slot_tags              (slot_tags),
      .fail_seen              (fail_seen),
      .record_spilled         (record_spilled)
  );

  gva_copy_issue u_issue (
      .clk             (clk),
      .rst_n           (rst_n),
      .issue_go        (issue_go),
      .issue_slot      (issue_slot),
      .issue_kind      (issue_kind),
      .slot_view       (slot_view),
      .slot_tags       (slot_tags),
      .issue_busy      (issue_busy),
      .issue_fire      (issue_fire),
      .issue_fire_slot (issue_fire_slot),
      .issue_low       (issue_low),
      .issue_count     (issue_count),
      .ram_read        (issue_ram_read),
      .ram_slot        (issue_ram_read_slot),
      .ram_data        (issue_ram_data),
      .fetch_valid     (fetch_valid),
      .fetch_wanted    (fetch_wanted),
      .fetch_address   (fetch_address),
      .fetch_length_dw (fetch_length_dw),
      .fetch_ready     (fetch_ready),
      .fetch_slot      (fetch_slot),
      .inbound_pnum    (rxp_copy_pnum),
      .copy_npt_valid  (copy_npt_valid),
      .copy_npt_desc   (copy_npt_desc),
      .npt_copy_ready  (npt_copy_ready),
      .fill_read_valid (fill_read_valid),
      .fill_read_header(fill_read_header),
      .fill_read_ready (fill_read_ready)
  );

  gva_copy_spill u_spill (
      .clk              (clk),
      .rst_n            (rst_n),
      .enclave_link_up  (ectl_copy_status.link_up),
      .cpb_copy_valid   (cpb_copy_valid),
      .cpb_copy_beat    (cpb_copy_beat),
      .cpb_copy_desc    (cpb_copy_desc),
      .copy_cpb_ready   (copy_cpb_ready),
      .fetch_start_valid(fetch_start_valid),
      .fetch_start_slot (fetch_start_slot),
      .fetch_beat_valid (fetch_beat_valid),
      .fetch_beat_data  (fetch_beat_data),
      .fetch_beat_eop   (fetch_beat_eop),
      .fetch_error_valid(fetch_error_valid),
      .fetch_error_cause(fetch_error_cause),
      .fetch_error_slot (fetch_error_slot),
      .ram_read         (spill_ram_read),
      .ram_claim        (spill_ram_claim),
      .ram_slot         (spill_ram_slot),
      .ram_data         (path_ram_data),
      .slot_view        (slot_view),
      .spill_account    (spill_account),
      .fill_read_valid  (fill_read_valid),
      .fill_read_header (fill_read_header),
      .fill_read_ready  (fill_read_ready),
      .copy_rxp_valid   (copy_rxp_valid),
      .copy_rxp_beat    (copy_rxp_beat),
      .rxp_copy_ready   (rxp_copy_ready)
  );

  gva_copy_fill u_fill (
      .clk                (clk),
      .rst_n              (rst_n),
      .enclave_link_up    (ectl_copy_status.link_up),
      .cpb_copy_fill_valid(cpb_copy_fill_valid),
      .cpb_copy_fill_beat (cpb_copy_fill_beat),
      .cpb_copy_fill_desc (cpb_copy_fill_desc),
      .copy_cpb_fill_ready(copy_cpb_fill_ready),
      .ram_read           (fill_ram_read),
      .ram_slot           (fill_ram_slot),
      .ram_claimed        (spill_ram_claim),
      .ram_data           (path_ram_data),
      .slot_view          (slot_view),
      .fill_write_account (fill_write_account),
      .fill_abort_account (fill_abort_account),
      .record_filled      (record_filled),
      .status_valid       (status_valid),
      .status_address     (status_address),
      .status_data        (status_data),
      .status_ready       (status_ready),
      .status_done        (status_done),
      .copy_txo_valid     (copy_txo_valid),
      .copy_txo_beat      (copy_txo_beat),
      .copy_txo_desc      (copy_txo_desc),
      .txo_copy_ready     (txo_copy_ready)
  );

  // Request addresses, enclave address for spill and window offset for fill
  gva_ram_1r1w #(
      .WIDTH(ADDR_W),
      .DEPTH(COPY_SLOTS),
      .MACRO(RAM_MACRO)
  ) u_issue_ram (
      .clk         (clk),
      .write_enable(issue_ram_write),
      .write_addr  (issue_ram_write_slot),
      .write_data  (issue_ram_write_data),
      .read_enable (issue_ram_read),
      .read_addr   (issue_ram_read_slot),
      .read_data   (issue_ram_data)
  );

  // Completion addresses, window offset for spill and enclave address for fill
  gva_ram_1r1w #(
      .WIDTH(ADDR_W),
      .DEPTH(COPY_SLOTS),
      .MACRO(RAM_MACRO)
  ) u_path_ram (
      .clk         (clk),
      .write_enable(path_ram_write),
      .write_addr  (path_ram_write_slot),
      .write_data  (path_ram_write_data),
      .read_enable (spill_ram_read || fill_ram_read),
      .read_addr   (spill_ram_read ? spill_ram_slot : fill_ram_slot),
      .read_data   (path_ram_data)
  );

  // Counter events and interrupt vector
  assign copy_svc_events = '{
          descriptor_failed: descriptor_failed,
          record_filled: record_filled,
          record_spilled: record_spilled
      };
  assign copy_svc_irq_vector = vector;

  // The host link and the size settings reach the engine only through the paths' reports
  logic unused_status;
  assign unused_status = ^{hctl_copy_link_up, ectl_copy_status.bdf, ectl_copy_status.max_payload,
                           ectl_copy_status.max_read_request};

endmodule
