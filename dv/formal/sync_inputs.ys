# synchronizer inputs of ery_top as elaborated, each fed by a flop, a reset synchronizer or a pin

# macros and the clock gate cell as black boxes
read_verilog -sv -lib rtl/lib/sram/RM_IHPSG13_*.sv
read_verilog -lib <<EOT
module sg13g2_slgcp_1 (output GCLK, input GATE, input CLK, input SCE);
endmodule
EOT

read_slang --keep-hierarchy -D SYNTHESIS -f rtl/ery_top.f --top ery_top
hierarchy -top ery_top
setattr -mod -set keep_hierarchy 1 ery_sync_bit* ery_rst_sync*
proc
flatten
opt_clean

# drivers of the first stages
select -set syncs t:ery_sync_bit*
select -set inputs @syncs %ci1:+[d_i] @syncs %d
select -set drivers @inputs %ci1 @inputs %d
select -set logic @drivers t:$*dff* t:ery_rst_sync* %u %d

select -assert-min 1 @syncs
select -count @syncs
select -list @logic %co1 @logic %d
select -assert-none @logic
