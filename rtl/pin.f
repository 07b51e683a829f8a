rtl/pin/wjr_pin_deskew.sv
rtl/pin/wjr_pin_router.sv
