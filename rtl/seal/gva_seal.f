rtl/seal/gva_seal_pkg.sv
rtl/seal/gva_seal_outbound_pkg.sv
rtl/seal/gva_seal_outbound_queue.sv
rtl/seal/gva_seal_outbound_events.sv
rtl/seal/gva_seal_outbound_decide.sv
rtl/seal/gva_seal_outbound_emit.sv
rtl/seal/gva_seal_outbound.sv
rtl/seal/gva_seal_inbound_pkg.sv
rtl/seal/gva_seal_replay.sv
rtl/seal/gva_seal_inbound_table.sv
rtl/seal/gva_seal_inbound_intake.sv
rtl/seal/gva_seal_inbound_verify.sv
rtl/seal/gva_seal_inbound_release.sv
rtl/seal/gva_seal_inbound.sv
rtl/seal/gva_seal_ctx_counts.sv
rtl/seal/gva_seal_ctx.sv
rtl/seal/gva_seal_read_start.sv
rtl/seal/gva_seal_read_hash.sv
rtl/seal/gva_seal_read.sv
rtl/seal/gva_seal.sv
