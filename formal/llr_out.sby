# =============================================================================
# llr_out.sby : LLR output count, stall and order proofs
# =============================================================================

[tasks]
prove
order
cover

[options]
prove: mode prove
prove: depth 4
# The order task is bounded at 16 cycles after reset. They reach the RAM
# write and read-back but not the RAM wrap at 825 beats.
order: mode bmc
order: depth 16
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc yices
order: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang -D SYNTHESIS -D FORMAL --top pcn_llr_out_formal pcn_pkg.sv pcn_clock_gate.sv pcn_ram_sp.sv fakeram7_2048x39.sv fakeram7_256x32.sv fakeram7_128x64.sv pcn_llr_out.sv pcn_llr_out_check.sv pcn_llr_out_bind.sv pcn_llr_out_formal.sv
order: read_slang -D SYNTHESIS -D FORMAL -D LLR_ORDER --top pcn_llr_out_formal pcn_pkg.sv pcn_clock_gate.sv pcn_ram_sp.sv fakeram7_2048x39.sv fakeram7_256x32.sv fakeram7_128x64.sv pcn_llr_out.sv pcn_llr_out_check.sv pcn_llr_out_bind.sv pcn_llr_out_formal.sv
cover: read_slang -D SYNTHESIS -D FORMAL --top pcn_llr_out_formal pcn_pkg.sv pcn_clock_gate.sv pcn_ram_sp.sv fakeram7_2048x39.sv fakeram7_256x32.sv fakeram7_128x64.sv pcn_llr_out.sv pcn_llr_out_check.sv pcn_llr_out_bind.sv pcn_llr_out_formal.sv
prep -top pcn_llr_out_formal

[files]
../rtl/common/pcn_pkg.sv
../rtl/common/pcn_clock_gate.sv
../rtl/common/pcn_ram_sp.sv
../rtl/macros/fakeram7_2048x39.sv
../rtl/macros/fakeram7_256x32.sv
../rtl/macros/fakeram7_128x64.sv
../rtl/backend/pcn_llr_out.sv
pcn_llr_out_check.sv
pcn_llr_out_bind.sv
pcn_llr_out_formal.sv
