+incdir+rtl
rtl/hek_pkg.sv
rtl/hek_ec_pkg.sv
rtl/hek_lanes.sv
rtl/hek_ecctl.sv
rtl/hek_ectail.sv
rtl/hek_ffe.sv
dv/unit/ec/tb_ec.sv
