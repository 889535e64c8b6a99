+incdir+rtl
rtl/hek_pkg.sv
rtl/hek_ffe.sv
dv/unit/front/hek_ffe_tb.sv
