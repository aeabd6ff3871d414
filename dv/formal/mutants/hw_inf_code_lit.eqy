# The code table rams sit behind the ram wrapper, which is the same in both copies, so it is
# kept as a black box whose inputs are compared and whose read data is shared.
[gold]
read_slang -U SYNTHESIS -I @GOLD@/include -F @GOLD@/lib/hw_lib.f -F @GOLD@/inf/hw_inf.f --top hw_inf_code -G DIST=0 -G SYMS=288 -G ROOT=9 -G LONG_W=9
blackbox hw_ram_1r1w*
prep -top hw_inf_code

[gate]
read_slang -U SYNTHESIS -I @GATE@/include -F @GATE@/lib/hw_lib.f -F @GATE@/inf/hw_inf.f --top hw_inf_code -G DIST=0 -G SYMS=288 -G ROOT=9 -G LONG_W=9
blackbox hw_ram_1r1w*
prep -top hw_inf_code

[collect *]
group *

[strategy simple]
use sat
depth 5
