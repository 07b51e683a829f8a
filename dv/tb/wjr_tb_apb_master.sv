// ============================================================================
// wjr_tb_apb_master.sv : APB4 master tasks with error check
// ============================================================================

module wjr_tb_apb_master
  import wjr_tb_pkg::ERROR_PRINT_LIMIT;
(
  input  logic        i_clk,
  output logic        o_psel,
  output logic        o_penable,
  output logic        o_pwrite,
  output logic [11:0] o_paddr,
  output logic [31:0] o_pwdata,
  output logic [ 3:0] o_pstrb,
  output logic [ 2:0] o_pprot,
  input  logic [31:0] i_prdata,
  input  logic        i_pready,
  input  logic        i_pslverr
);

  int unsigned errors = 0;
  int unsigned accesses = 0;
  int unsigned wait_limit = 64;
  bit          hung = 1'b0;

  function automatic void report(input string message);
    errors++;
    if (errors <= ERROR_PRINT_LIMIT) begin
      $display("ERROR APB: %s", message);
    end else if (errors == ERROR_PRINT_LIMIT + 1) begin
      $display("ERROR APB: more than %0d errors, later ones are counted but not printed",
               ERROR_PRINT_LIMIT);
    end
  endfunction

  initial begin
    o_psel    = 1'b0;
    o_penable = 1'b0;
    o_pwrite  = 1'b0;
    o_paddr   = '0;
    o_pwdata  = '0;
    o_pstrb   = '0;
    o_pprot   = '0;
  end

  // ==========================================================================
  // Transfer
  // ==========================================================================
  // The master drives on the falling edge, and the completing rising edge is
  // sampled by a static process, so the transfer never races the slave.
  int unsigned        completions = 0;
  logic        [31:0] sampled_data;
  logic               sampled_error;

  always @(posedge i_clk) begin
    if (o_psel && o_penable && i_pready) begin
      sampled_data  = i_prdata;
      sampled_error = i_pslverr;
      completions++;
    end
  end

  task automatic transfer(input logic write, input logic [11:0] address, input logic [31:0] data,
                          input logic [3:0] strobe, output logic [31:0] read_data,
                          output logic slave_error);
    int unsigned waits = 0;
    int unsigned completed_before;
    @(negedge i_clk);
    o_psel    = 1'b1;
    o_penable = 1'b0;
    o_pwrite  = write;
    o_paddr   = address;
    o_pwdata  = write ? data : 32'h0;
    o_pstrb   = write ? strobe : 4'h0;
    @(negedge i_clk);
    completed_before = completions;
    o_penable        = 1'b1;
    forever begin
      @(negedge i_clk);
      if (completions != completed_before) break;
      waits++;
      if (waits > wait_limit) begin
        report($sformatf("no PREADY within %0d cycles at 0x%03h", wait_limit, address));
        hung = 1'b1;
        break;
      end
    end
    read_data   = sampled_data;
    slave_error = sampled_error;
    o_psel      = 1'b0;
    o_penable   = 1'b0;
    accesses++;
  endtask

  // ==========================================================================
  // Register access
  // ==========================================================================
  task automatic write(input logic [11:0] address, input logic [31:0] data,
                       input logic expect_error = 1'b0);
    logic [31:0] unused;
    logic        slave_error;
    transfer(1'b1, address, data, 4'hF, unused, slave_error);
    if (slave_error !== expect_error) begin
      report($sformatf(
             "write 0x%08h to 0x%03h gave PSLVERR %0b, expected %0b",
             data,
             address,
             slave_error,
             expect_error
             ));
    end
  endtask

  task automatic read(input logic [11:0] address, output logic [31:0] data,
                      input logic expect_error = 1'b0);
    logic slave_error;
    transfer(1'b0, address, 32'h0, 4'h0, data, slave_error);
    if (slave_error !== expect_error) begin
      report($sformatf(
             "read of 0x%03h gave PSLVERR %0b, expected %0b", address, slave_error, expect_error));
    end
  endtask

  // Writes with each setup phase in the cycle after the access before it,
  // and gap idle cycles ahead of the last write
  task automatic write_burst(input logic [11:0] address[$], input logic [31:0] data[$],
                             input int unsigned gap = 0);
    int unsigned waits;
    int unsigned completed_before;
    @(negedge i_clk);
    foreach (address[n]) begin
      if (n != 0 && n == address.size() - 1 && gap != 0) begin
        o_psel    = 1'b0;
        o_penable = 1'b0;
        repeat (gap) @(negedge i_clk);
      end
      o_psel    = 1'b1;
      o_penable = 1'b0;
      o_pwrite  = 1'b1;
      o_paddr   = address[n];
      o_pwdata  = data[n];
      o_pstrb   = 4'hF;
      @(negedge i_clk);
      completed_before = completions;
      o_penable        = 1'b1;
      waits            = 0;
      while (completions == completed_before && !hung) begin
        @(negedge i_clk);
        if (completions != completed_before) break;
        waits++;
        if (waits > wait_limit) begin
          report($sformatf("no PREADY within %0d cycles at 0x%03h", wait_limit, address[n]));
          hung = 1'b1;
        end
      end
      accesses++;
      if (hung) break;
      if (sampled_error) begin
        report($sformatf("write 0x%08h to 0x%03h gave PSLVERR", data[n], address[n]));
      end
    end
    o_psel    = 1'b0;
    o_penable = 1'b0;
  endtask

  task automatic write64(input logic [11:0] address, input logic [63:0] data);
    write(address, data[31:0]);
    write(address + 12'h4, data[63:32]);
  endtask

  task automatic read64(input logic [11:0] address, output logic [63:0] data);
    logic [31:0] low, high;
    read(address, low);
    read(address + 12'h4, high);
    data = {high, low};
  endtask

endmodule
