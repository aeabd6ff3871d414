[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 20
multiclock off
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang -U SYNTHESIS -I rtl/include rtl/lib/hw_ram_1p.v rtl/inf/hw_inf_copy.v hw_inf_copy_formal.sv --top hw_inf_copy_formal
prep -flatten -top hw_inf_copy_formal
# history ram read data is free, so the ram itself drops out
cutpoint hw_inf_copy_formal/w:u_copy.cp_ram_rdata
opt_clean -purge
cover: chformal -assert -remove */*

# paths are taken from the folder that holds rtl/ and dv/, the repository or a mutant copy
[files]
rtl rtl
dv/formal/inf/hw_inf_copy_formal.sv
