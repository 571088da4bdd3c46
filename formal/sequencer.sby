# =============================================================================
# sequencer.sby : job retirement proofs
# =============================================================================

[tasks]
prove
bound
cover

[options]
prove: mode prove
prove: depth 4
bound: mode prove
bound: depth 6
cover: mode cover
cover: depth 60

[engines]
prove: smtbmc bitwuzla
bound: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
prove: read_slang -D SYNTHESIS -D FORMAL --top pcn_sequencer_formal pcn_pkg.sv pcn_gain_table.sv pcn_job_queue.sv pcn_dc_store.sv pcn_dc_history.sv pcn_sequencer.sv pcn_job_queue_check.sv pcn_job_queue_bind.sv pcn_sequencer_check.sv pcn_sequencer_bind.sv pcn_sequencer_formal.sv
bound: read_slang -D SYNTHESIS -D FORMAL -D RETIRE_BOUND --top pcn_sequencer_formal pcn_pkg.sv pcn_gain_table.sv pcn_job_queue.sv pcn_dc_store.sv pcn_dc_history.sv pcn_sequencer.sv pcn_job_queue_check.sv pcn_job_queue_bind.sv pcn_sequencer_check.sv pcn_sequencer_bind.sv pcn_sequencer_formal.sv
# The cover task keeps the assumptions of the bound, so it shows them met by
# traces that retire jobs in every way. The queue's own covers are left to
# its proof, because one job at a time never fills it.
cover: read_slang -D SYNTHESIS -D FORMAL -D RETIRE_BOUND --top pcn_sequencer_formal pcn_pkg.sv pcn_gain_table.sv pcn_job_queue.sv pcn_dc_store.sv pcn_dc_history.sv pcn_sequencer.sv pcn_sequencer_check.sv pcn_sequencer_bind.sv pcn_sequencer_formal.sv
prep -top pcn_sequencer_formal

[files]
../rtl/acq/pcn_gain_table.sv
../rtl/ctrl/pcn_job_queue.sv
../rtl/ctrl/pcn_dc_store.sv
../rtl/ctrl/pcn_dc_history.sv
../rtl/ctrl/pcn_sequencer.sv
pcn_job_queue_check.sv
pcn_job_queue_bind.sv
pcn_sequencer_check.sv
pcn_sequencer_bind.sv
pcn_sequencer_formal.sv

--pycode-begin--
exec(open("small_package.py").read())
output("[file pcn_pkg.sv]")
# The job marks need more counter range than the buffer proofs
for line in small_package("../rtl/common/pcn_pkg.sv", dict(SMALL_SIZES, TimeWidth=13, GainLogDepth=3)):
    output(line)
--pycode-end--
