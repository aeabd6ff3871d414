[tasks]
prove
progress
cover

[options]
prove: mode prove
prove: depth 2
progress: mode prove
progress: depth 10
cover: mode cover
cover: depth 30
multiclock off
vcd_sim on
timeout 1200

[engines]
smtbmc bitwuzla

[script]
read_slang -U SYNTHESIS -I rtl/include -F rtl/lib/hw_lib.f -F rtl/stg/hw_stg.f hw_stg_formal.sv hw_stg_formal_check.sv --top hw_stg_formal
hierarchy -top hw_stg_formal
# line data and check bits read from the staging ram are free, which covers every secded outcome
cutpoint hw_stg_formal/w:u_stg.ram_rd_line hw_stg_formal/w:u_stg.ram_rd_check
prep -flatten -top hw_stg_formal
# memories become flops, so that data no property reads can be dropped and the checker can see
# the words of the link, free-list and first-page memories
memory_map
cd hw_stg_formal
connect -set u_stg.u_formal_check.link_words[1:0] u_stg.u_page.pg_link_mem[0]
connect -set u_stg.u_formal_check.link_words[3:2] u_stg.u_page.pg_link_mem[1]
connect -set u_stg.u_formal_check.link_words[5:4] u_stg.u_page.pg_link_mem[2]
connect -set u_stg.u_formal_check.link_words[7:6] u_stg.u_page.pg_link_mem[3]
connect -set u_stg.u_formal_check.free_words[1:0] u_stg.u_page.u_free_list.fifo_mem[0]
connect -set u_stg.u_formal_check.free_words[3:2] u_stg.u_page.u_free_list.fifo_mem[1]
connect -set u_stg.u_formal_check.free_words[5:4] u_stg.u_page.u_free_list.fifo_mem[2]
connect -set u_stg.u_formal_check.free_words[7:6] u_stg.u_page.u_free_list.fifo_mem[3]
connect -set u_stg.u_formal_check.first_words[1:0] u_stg.u_oq.oq_first_page_q[0]
connect -set u_stg.u_formal_check.first_words[3:2] u_stg.u_oq.oq_first_page_q[1]
connect -set u_stg.u_formal_check.first_words[5:4] u_stg.u_oq.oq_first_page_q[2]
connect -set u_stg.u_formal_check.first_words[7:6] u_stg.u_oq.oq_first_page_q[3]
cd ..
opt -fast
splitcells
opt_clean -purge
# The read bound needs more depth than the ownership proof. It is proved with every other
# assertion assumed, which is sound because task prove shows those hold in every reachable state.
prove: chformal -assert -remove */*a_read_progress
progress: select -set read_progress */*a_read_progress
progress: chformal -assert2assume */* @read_progress %d
cover: chformal -assert -remove */*

# paths are taken from the repository root, where make runs sby
[files]
rtl rtl
dv/formal/stg/hw_stg_formal.sv
dv/formal/stg/hw_stg_formal_check.sv
