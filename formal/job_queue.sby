# =============================================================================
# job_queue.sby : job queue order, count and drop proofs
# =============================================================================

[tasks]
small
full
cover

[options]
small: mode prove
full: mode prove
cover: mode cover
cover: depth 20
full: depth 3

[engines]
small: abc pdr
full: smtbmc bitwuzla
cover: smtbmc yices

[script]
small: read_slang -D SYNTHESIS -D FORMAL --top pcn_job_queue_formal -G Depth=4 pcn_pkg.sv pcn_formal_pkg.sv pcn_job_queue.sv pcn_job_queue_check.sv pcn_job_queue_formal.sv
full: read_slang -D SYNTHESIS -D FORMAL -D FULL_SIZE --top pcn_job_queue_formal -G Depth=8 pcn_pkg.sv pcn_formal_pkg.sv pcn_job_queue.sv pcn_job_queue_check.sv pcn_job_queue_formal.sv
cover: read_slang -D SYNTHESIS -D FORMAL --top pcn_job_queue_formal -G Depth=4 pcn_pkg.sv pcn_formal_pkg.sv pcn_job_queue.sv pcn_job_queue_check.sv pcn_job_queue_formal.sv
prep -top pcn_job_queue_formal

[files]
../rtl/common/pcn_pkg.sv
../rtl/ctrl/pcn_job_queue.sv
pcn_formal_pkg.sv
pcn_job_queue_check.sv
pcn_job_queue_formal.sv
