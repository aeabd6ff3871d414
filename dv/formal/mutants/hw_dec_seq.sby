[options]
mode prove
multiclock off
timeout 900

[engines]
abc scorr; pdr

[script]
read_slang -U SYNTHESIS -I @GOLD@/include @GOLD@/lib/hw_skid.v -F @GOLD@/dec/hw_dec.f --top hw_dec_seq
prep -flatten -top hw_dec_seq
rename hw_dec_seq gold
design -stash gold
read_slang -U SYNTHESIS -I @GATE@/include @GATE@/lib/hw_skid.v -F @GATE@/dec/hw_dec.f --top hw_dec_seq
prep -flatten -top hw_dec_seq
rename hw_dec_seq gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
read_verilog -sv -formal hw_dec_seq_miter.sv
prep -flatten -top hw_dec_seq_miter
memory_map
opt_clean -purge
# registers without a reset start at zero in both copies
setundef -zero -init

[files]
dv/formal/mutants/hw_dec_seq_miter.sv
