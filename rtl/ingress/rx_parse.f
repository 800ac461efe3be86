rtl/pkg/edy_pkg.sv
rtl/ingress/edy_rx_parse_pkg.sv
rtl/ingress/edy_rx_parse_hdr.sv
rtl/ingress/edy_rx_parse_rotate.sv
rtl/ingress/edy_rx_parse.sv
