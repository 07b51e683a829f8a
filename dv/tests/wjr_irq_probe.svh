// ============================================================================
// wjr_irq_probe.svh : Interrupt register probe at the end of a test
// ============================================================================

// Interrupt registers read back-to-back over APB, with the enables of the
// test and then with every enable set, so the interrupt monitor checks every
// test. A TAP write to them must have settled first.
bit irq_probing = 1'b0;

task automatic irq_probe();
  logic [31:0] enable;
  logic [31:0] data;
  if (irq_probing || u_apb.hung || !core_rst_n) begin
    $display("INFO %s: no interrupt probe (%s)", test_name,
             irq_probing ? "probe failed" : (u_apb.hung ? "APB hung" : "core reset asserted"));
    return;
  end
  irq_probing = 1'b1;
  wait (!u_irqmon.tap_open);
  read_reg(REG_ERROR, data);
  read_reg(REG_EVENT, data);
  read_reg(REG_IRQ_ENABLE, enable);
  write_reg(REG_IRQ_ENABLE, 32'h0003_FFFF);
  read_reg(REG_ERROR, data);
  read_reg(REG_EVENT, data);
  read_reg(REG_IRQ_ENABLE, data);
  write_reg(REG_IRQ_ENABLE, enable);
  check(u_irqmon.high_checks + u_irqmon.low_checks != 0, "interrupt monitor made no check");
endtask
