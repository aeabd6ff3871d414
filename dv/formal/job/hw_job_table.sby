[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40
multiclock off
timeout 900

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -U SYNTHESIS -I rtl/include rtl/job/hw_job_config.v rtl/job/hw_job_slots.v hw_job_table_formal.sv --top hw_job_table_formal
prep -flatten -top hw_job_table_formal
memory_map
opt -fast
opt_clean -purge
cover: chformal -assert -remove */*

[files]
rtl rtl
dv/formal/job/hw_job_table_formal.sv
