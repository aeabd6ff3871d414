[tasks]
output
bitmap
window
data
cover

[options]
output: mode prove
output: depth 2
bitmap: mode prove
bitmap: depth 2
window: mode prove
window: depth 2
data: mode prove
data: depth 2
cover: mode cover
cover: depth 24
multiclock off
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang -U SYNTHESIS -I rtl/include -F rtl/lib/hw_lib.f -F rtl/job/hw_job_mem.f hw_job_wr_formal.sv --top hw_job_wr_formal
prep -flatten -top hw_job_wr_formal
# buffer read data is free, so both buffer rams drop out
cutpoint hw_job_wr_formal/w:u_wr.u_obuf.drain_data hw_job_wr_formal/w:u_wr.u_bbuf.drain_data
memory_map
opt -fast
opt_clean -purge
# The proofs are staged to keep each induction short. Tasks output and bitmap prove the
# lemmas of their buffer with no assumption beyond the environment, window proves the
# address register and the AW port with the buffer lemmas assumed, and data proves the W
# channel with the burst shape lemmas assumed. Each lemma assumed by a task is proved in
# every reachable state by another task that does not assume it.
select -set buffers */*l_bmo_window */*l_job */*l_half_* */*l_slot_*
select -set shape */*l_half_shape */*l_aw_source
select -set data */*l_fifo_pointers */*l_data */*l_gap */*a_w_* */*a_wf_room */*a_wq_room
output: chformal -assert -remove */* */g_buf?0?.* %d
bitmap: chformal -assert -remove */* */g_buf?1?.* %d
window: chformal -assert2assume @buffers
window: chformal -assert -remove @data
data: chformal -assert2assume @shape
data: chformal -assert -remove */* @data %d
cover: chformal -assert -remove */*
~cover: chformal -cover -remove */*
# logic that only the removed checks read drops out
opt_clean -purge

# paths are taken from the repository root, where make runs sby
[files]
rtl rtl
dv/formal/job/hw_job_wr_formal.sv
