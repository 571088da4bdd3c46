rtl/common/pcn_pkg.sv
rtl/ctrl/pcn_csr.sv
dv/unit/csr/tb_csr.sv
