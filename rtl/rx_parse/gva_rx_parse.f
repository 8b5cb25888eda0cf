rtl/rx_parse/gva_rx_decode.sv
rtl/rx_parse/gva_rx_route.sv
rtl/rx_parse/gva_rx_np_queue.sv
rtl/rx_parse/gva_rx_parse.sv
