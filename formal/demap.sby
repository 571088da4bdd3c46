# =============================================================================
# demap.sby : demapper beat packing bounds
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top pcn_demap_formal pcn_pkg.sv pcn_demap.sv pcn_demap_check.sv pcn_demap_bind.sv pcn_demap_formal.sv
prep -top pcn_demap_formal

[files]
../rtl/common/pcn_pkg.sv
../rtl/backend/pcn_demap.sv
pcn_demap_check.sv
pcn_demap_bind.sv
pcn_demap_formal.sv
