# =============================================================================
# capture.sby : capture buffer read margin proofs
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 80

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL --top pcn_capture_formal pcn_pkg.sv pcn_clock_gate.sv pcn_ram_sp.sv fakeram7_2048x39.sv fakeram7_256x32.sv fakeram7_128x64.sv pcn_capture.sv pcn_capture_check.sv pcn_capture_bind.sv pcn_capture_formal.sv
hierarchy -top pcn_capture_formal
# The margins concern which pair each word holds, not the samples, so the
# memory is cut out and its words are followed by the checker.
cutpoint pcn_ram_sp
prep -top pcn_capture_formal

[files]
../rtl/common/pcn_clock_gate.sv
../rtl/common/pcn_ram_sp.sv
../rtl/macros/fakeram7_2048x39.sv
../rtl/macros/fakeram7_256x32.sv
../rtl/macros/fakeram7_128x64.sv
../rtl/acq/pcn_capture.sv
pcn_capture_check.sv
pcn_capture_bind.sv
pcn_capture_formal.sv

--pycode-begin--
exec(open("small_package.py").read())
output("[file pcn_pkg.sv]")
# The buffer halves once more, so that a read of an overwritten sample is
# reached within the cover depth.
sizes = dict(SMALL_SIZES, FftSize=8, CpLen=2, SymSamples=10, SymCycles=40, CaptureDepth=32)
for line in small_package("../rtl/common/pcn_pkg.sv", sizes):
    output(line)
--pycode-end--
