[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_slang -DFORMAL -G Width=2 -G Depth=4 --top ery_async_fifo ery_sync_bit.sv ery_rst_sync.sv ery_async_fifo.sv ery_async_fifo_props.sv
prep -top ery_async_fifo

[files]
rtl/ery_assert.svh
rtl/lib/ery_sync_bit.sv
rtl/lib/ery_rst_sync.sv
rtl/lib/ery_async_fifo.sv
dv/formal/ery_async_fifo_props.sv
