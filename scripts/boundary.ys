proc
flatten
opt_clean

# every unit output comes from a flop or a RAM, so no input reaches an output through logic
select -set inputs i:* w:clk %d
select -assert-none @inputs %co*:-$adff,$dff,$dffe,$adffe,$sdff,$sdffe,$sdffce,$aldff,$aldffe,$dffsr,$dffsre,$mem_v2 o:* %i
