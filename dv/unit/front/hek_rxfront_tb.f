+incdir+rtl
rtl/hek_pkg.sv
rtl/hek_rxfront.sv
dv/unit/front/hek_rxfront_tb.sv
