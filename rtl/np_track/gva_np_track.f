rtl/np_track/gva_read_pkg.sv
rtl/np_track/gva_np_split.sv
rtl/np_track/gva_np_match.sv
rtl/np_track/gva_np_request.sv
rtl/np_track/gva_np_intake.sv
rtl/np_track/gva_np_sweep.sv
rtl/np_track/gva_np_tags.sv
rtl/np_track/gva_np_seal_walk.sv
rtl/np_track/gva_np_select.sv
rtl/np_track/gva_np_txo.sv
rtl/np_track/gva_np_issue.sv
rtl/np_track/gva_np_track.sv
