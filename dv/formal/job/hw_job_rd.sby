[tasks]
own
land
deliver
cover

[options]
own: mode prove
own: depth 2
land: mode prove
land: depth 2
deliver: mode prove
deliver: depth 2
cover: mode cover
cover: depth 16
multiclock off
timeout 900

[engines]
own: smtbmc bitwuzla
land: smtbmc bitwuzla
deliver: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -U SYNTHESIS -I rtl/include -F rtl/lib/hw_lib.f -F rtl/job/hw_job_mem.f hw_job_rd_formal.sv --top hw_job_rd_formal
prep -flatten -top hw_job_rd_formal
# landing ram read data is free, so the ram itself drops out
cutpoint hw_job_rd_formal/w:u_rd.u_land.rd_ram_rdata
memory_map
opt -fast
opt_clean -purge
# The proofs are staged to keep each induction short. Task own proves slot ownership with no
# assumption beyond the environment, land proves arrival with the ownership lemmas assumed,
# and deliver proves delivery, the output register and kills with both assumed. Each lemma
# assumed by a task is proved in every reachable state by an earlier one.
select -set ownership */*l_class_counts */*a_alloc_* */*a_ar_client */*a_ram_port */*l_address_clients */*l_read_id */*l_idle_client */*l_slot_fields */*l_request_beats
select -set arrival */*l_slot_arrival */*l_arrival_* */*l_burst* */*a_take*
select -set delivery */*l_slot_delivery */*l_delivery_* */*a_deliver* */*a_release* */*l_pipe_* */*l_out_* */*a_out_* */*a_outq_* */*a_dead_* */*a_killed_* */*a_busy_* */*l_order* */*a_out_order */*a_out_last */*a_drop_*
own: chformal -assert -remove @arrival @delivery
land: chformal -assert2assume @ownership
land: chformal -assert -remove @delivery
deliver: chformal -assert2assume @ownership @arrival
cover: chformal -assert -remove */*

# paths are taken from the repository root, where make runs sby
[files]
rtl rtl
dv/formal/job/hw_job_rd_formal.sv
