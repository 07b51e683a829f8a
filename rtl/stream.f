rtl/stream/wjr_stream_pkg.sv
rtl/stream/wjr_stream_ingress.sv
rtl/stream/wjr_stream_unpack.sv
rtl/stream/wjr_stream_maskq.sv
rtl/stream/wjr_stream_pack.sv
rtl/stream/wjr_stream_egress.sv
rtl/stream/wjr_stream_port.sv
