rtl/pkg/cla_ecc_pkg.sv
rtl/pkg/cla_match_pkg.sv
rtl/pkg/cla_layout_ipv4.sv
-f rtl/cla_body.f
