[tasks]
own
land
cover

[options]
own: mode prove
own: depth 3
land: mode bmc
land: depth 10
cover: mode cover
cover: depth 16
multiclock off
timeout 900

[engines]
own: smtbmc bitwuzla
land: smtbmc yices
cover: smtbmc bitwuzla

[script]
read_slang -U SYNTHESIS -I rtl/include -F rtl/lib/hw_lib.f -F rtl/job/hw_job_mem.f hw_job_rd_formal.sv --top hw_job_rd_formal
prep -flatten -top hw_job_rd_formal
# landing ram read data is free, so the ram itself drops out
cutpoint hw_job_rd_formal/w:u_rd.u_land.rd_ram_rdata
memory_map
opt -fast
opt_clean -purge
# Slot ownership is proved by induction. The beat accounting needs lemmas on the per-client
# slot lists and is checked to a bounded depth.
own: chformal -assert -remove */a_take* */a_deliver* */a_release* */a_ar_client
cover: chformal -assert -remove */*

# paths are taken from the repository root, where make runs sby
[files]
rtl rtl
dv/formal/job/hw_job_rd_formal.sv
