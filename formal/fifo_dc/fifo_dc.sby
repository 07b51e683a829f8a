[tasks]
order
flush
cover

[options]
order: mode prove
flush: mode prove
cover: mode cover
cover: depth 40
multiclock on

[engines]
order: abc pdr
flush: abc pdr
cover: smtbmc bitwuzla

[script]
order: read_slang -D FORMAL --top wjr_fifo_dc_formal -G ALLOW_FLUSH=0 wjr_sync_bit.sv wjr_ram_1r1w.sv wjr_fifo_dc.sv wjr_fifo_dc_formal.sv
flush: read_slang -D FORMAL --top wjr_fifo_dc_formal -G ALLOW_FLUSH=1 wjr_sync_bit.sv wjr_ram_1r1w.sv wjr_fifo_dc.sv wjr_fifo_dc_formal.sv
cover: read_slang -D FORMAL --top wjr_fifo_dc_formal -G ALLOW_FLUSH=1 wjr_sync_bit.sv wjr_ram_1r1w.sv wjr_fifo_dc.sv wjr_fifo_dc_formal.sv
prep -top wjr_fifo_dc_formal

[files]
../../rtl/common/wjr_sync_bit.sv
../../rtl/common/wjr_ram_1r1w.sv
../../rtl/common/wjr_fifo_dc.sv
wjr_fifo_dc_formal.sv
