# =============================================================================
# specbuf.sby : spectrum buffer slot ownership proofs
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL --top pcn_specbuf_formal pcn_pkg.sv pcn_clock_gate.sv pcn_ram_sp.sv fakeram7_2048x39.sv fakeram7_256x32.sv fakeram7_128x64.sv pcn_specbuf.sv pcn_specbuf_check.sv pcn_specbuf_bind.sv pcn_specbuf_formal.sv
hierarchy -top pcn_specbuf_formal
# Ownership does not depend on the stored spectra, so the macros are cut out.
cutpoint fakeram7_256x32
prep -top pcn_specbuf_formal

[files]
../rtl/common/pcn_pkg.sv
../rtl/common/pcn_clock_gate.sv
../rtl/common/pcn_ram_sp.sv
../rtl/macros/fakeram7_2048x39.sv
../rtl/macros/fakeram7_256x32.sv
../rtl/macros/fakeram7_128x64.sv
../rtl/rx/pcn_specbuf.sv
pcn_specbuf_check.sv
pcn_specbuf_bind.sv
pcn_specbuf_formal.sv
