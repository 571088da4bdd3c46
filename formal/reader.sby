# =============================================================================
# reader.sby : symbol reader window order and margin proofs
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 80

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL --top pcn_reader_formal pcn_pkg.sv pcn_reader.sv pcn_reader_check.sv pcn_reader_bind.sv pcn_reader_formal.sv
prep -top pcn_reader_formal

[files]
../rtl/rx/pcn_reader.sv
pcn_reader_check.sv
pcn_reader_bind.sv
pcn_reader_formal.sv

--pycode-begin--
exec(open("small_package.py").read())
output("[file pcn_pkg.sv]")
for line in small_package("../rtl/common/pcn_pkg.sv"):
    output(line)
--pycode-end--
