// Register service checks
module gva_svc_sva
  import gva_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           rxp_svc_valid,
    input gva_reg_req_t   rxp_svc_req,
    input logic           svc_rxp_ready,
    input logic           svc_txo_cpl_valid,
    input gva_local_cpl_t svc_txo_cpl,
    input logic           txo_svc_cpl_ready,
    input logic           svc_txo_irq_valid,
    input gva_irq_t       svc_txo_irq,
    input logic           txo_svc_irq_ready,
    input logic           svc_xlt_enclave_table_valid,
    input gva_table_req_t svc_xlt_enclave_table_req,
    input logic           xlt_svc_enclave_table_ready,
    input logic           svc_xlt_host_table_valid,
    input gva_table_req_t svc_xlt_host_table_req,
    input logic           xlt_svc_host_table_ready,
    input logic           svc_xlt_view_valid,
    input gva_table_req_t svc_xlt_view_req,
    input logic           xlt_svc_view_ready
);

  // Quiet in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !svc_rxp_ready && !svc_txo_cpl_valid &&
                   !svc_txo_irq_valid && !svc_xlt_enclave_table_valid &&
                   !svc_xlt_host_table_valid && !svc_xlt_view_valid);

  // Offers hold until taken
  a_cpl_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   svc_txo_cpl_valid && !txo_svc_cpl_ready |=>
                   svc_txo_cpl_valid && $stable(
      svc_txo_cpl
  ));

  a_irq_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   svc_txo_irq_valid && !txo_svc_irq_ready |=>
                   svc_txo_irq_valid && $stable(
      svc_txo_irq
  ));

  a_enclave_table_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   svc_xlt_enclave_table_valid && !xlt_svc_enclave_table_ready |=>
                   svc_xlt_enclave_table_valid && $stable(
      svc_xlt_enclave_table_req
  ));

  a_host_table_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   svc_xlt_host_table_valid && !xlt_svc_host_table_ready |=>
                   svc_xlt_host_table_valid && $stable(
      svc_xlt_host_table_req
  ));

  a_view_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   svc_xlt_view_valid && !xlt_svc_view_ready |=>
                   svc_xlt_view_valid && $stable(
      svc_xlt_view_req
  ));

  // One table access at a time, and the view port only reads
  a_one_table :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {svc_xlt_enclave_table_valid, svc_xlt_host_table_valid, svc_xlt_view_valid}
  ));

  a_view_read_only :
  assert property (@(posedge clk) disable iff (!rst_n)
                   svc_xlt_view_valid |-> !svc_xlt_view_req.write);

  // Completions describe a successful 1 or 2 DW read
  a_cpl_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
                   svc_txo_cpl_valid |-> svc_txo_cpl.hdr.status == CPL_SC &&
                   svc_txo_cpl.hdr.with_data && svc_txo_cpl.hdr.byte_count >= 1 &&
                   svc_txo_cpl.hdr.byte_count <= 8 &&
                   (svc_txo_cpl.hdr.length_dw == 1 || svc_txo_cpl.hdr.length_dw == 2));

  // Requests are 1 or 2 DW
  a_req_length :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rxp_svc_valid |-> rxp_svc_req.length_dw == 1 || rxp_svc_req.length_dw == 2);

endmodule

bind gva_svc gva_svc_sva u_gva_svc_sva (
    .clk(clk),
    .rst_n(rst_n),
    .rxp_svc_valid(rxp_svc_valid),
    .rxp_svc_req(rxp_svc_req),
    .svc_rxp_ready(svc_rxp_ready),
    .svc_txo_cpl_valid(svc_txo_cpl_valid),
    .svc_txo_cpl(svc_txo_cpl),
    .txo_svc_cpl_ready(txo_svc_cpl_ready),
    .svc_txo_irq_valid(svc_txo_irq_valid),
    .svc_txo_irq(svc_txo_irq),
    .txo_svc_irq_ready(txo_svc_irq_ready),
    .svc_xlt_enclave_table_valid(svc_xlt_enclave_table_valid),
    .svc_xlt_enclave_table_req(svc_xlt_enclave_table_req),
    .xlt_svc_enclave_table_ready(xlt_svc_enclave_table_ready),
    .svc_xlt_host_table_valid(svc_xlt_host_table_valid),
    .svc_xlt_host_table_req(svc_xlt_host_table_req),
    .xlt_svc_host_table_ready(xlt_svc_host_table_ready),
    .svc_xlt_view_valid(svc_xlt_view_valid),
    .svc_xlt_view_req(svc_xlt_view_req),
    .xlt_svc_view_ready(xlt_svc_view_ready)
);
