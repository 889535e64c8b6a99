+incdir+rtl
rtl/hek_pkg.sv
rtl/hek_ec_pkg.sv
rtl/hek_probe.sv
rtl/hek_rxfront.sv
rtl/hek_lanes.sv
rtl/hek_ecctl.sv
rtl/hek_ectail.sv
rtl/hek_ffe.sv
rtl/hek_dfe.sv
rtl/hek_timing.sv
rtl/hek_regs.sv
rtl/hek_top.sv
