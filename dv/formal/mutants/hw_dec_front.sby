[options]
mode prove
multiclock off
timeout 900

[engines]
abc scorr; pdr

[script]
read_slang -U SYNTHESIS -I @GOLD@/include -F @GOLD@/dec/hw_dec.f hw_dec_front.sv --top hw_dec_front
prep -flatten -top hw_dec_front
rename hw_dec_front gold
design -stash gold
read_slang -U SYNTHESIS -I @GATE@/include -F @GATE@/dec/hw_dec.f hw_dec_front.sv --top hw_dec_front
prep -flatten -top hw_dec_front
rename hw_dec_front gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
read_verilog -sv -formal hw_dec_front_miter.sv
prep -flatten -top hw_dec_front_miter
# Patch values read from the table are free and the same in both copies, because the mutant
# can only change which lanes take them.
cd hw_dec_front_miter
cutpoint w:u_gold.u_patch.g_merge*lane_patch
connect -set u_gate.u_patch.g_merge[0].lane_patch u_gold.u_patch.g_merge[0].lane_patch
connect -set u_gate.u_patch.g_merge[1].lane_patch u_gold.u_patch.g_merge[1].lane_patch
connect -set u_gate.u_patch.g_merge[2].lane_patch u_gold.u_patch.g_merge[2].lane_patch
connect -set u_gate.u_patch.g_merge[3].lane_patch u_gold.u_patch.g_merge[3].lane_patch
connect -set u_gate.u_patch.g_merge[4].lane_patch u_gold.u_patch.g_merge[4].lane_patch
connect -set u_gate.u_patch.g_merge[5].lane_patch u_gold.u_patch.g_merge[5].lane_patch
connect -set u_gate.u_patch.g_merge[6].lane_patch u_gold.u_patch.g_merge[6].lane_patch
connect -set u_gate.u_patch.g_merge[7].lane_patch u_gold.u_patch.g_merge[7].lane_patch
connect -set u_gate.u_patch.g_merge[8].lane_patch u_gold.u_patch.g_merge[8].lane_patch
connect -set u_gate.u_patch.g_merge[9].lane_patch u_gold.u_patch.g_merge[9].lane_patch
connect -set u_gate.u_patch.g_merge[10].lane_patch u_gold.u_patch.g_merge[10].lane_patch
connect -set u_gate.u_patch.g_merge[11].lane_patch u_gold.u_patch.g_merge[11].lane_patch
connect -set u_gate.u_patch.g_merge[12].lane_patch u_gold.u_patch.g_merge[12].lane_patch
connect -set u_gate.u_patch.g_merge[13].lane_patch u_gold.u_patch.g_merge[13].lane_patch
connect -set u_gate.u_patch.g_merge[14].lane_patch u_gold.u_patch.g_merge[14].lane_patch
connect -set u_gate.u_patch.g_merge[15].lane_patch u_gold.u_patch.g_merge[15].lane_patch
cd ..
opt_clean -purge
memory_map
opt_clean -purge
# registers without a reset start at zero in both copies
setundef -zero -init

[files]
dv/formal/mutants/hw_dec_front.sv
dv/formal/mutants/hw_dec_front_miter.sv
