// APB master

localparam int APB_WAIT_LIMIT = 16;

// Give the PSLVERR that the register map asks of an access
function automatic bit apb_error_expected(input bit write, input logic [11:0] addr);
  int hart;
  int offset;
  if (addr[1:0] != 2'b00) return 1'b1;

  // Common registers, ID and STATUS read-only
  if (addr <= 12'h014) return write && (addr == 12'h000 || addr == 12'h008);

  // Per-hart blocks, every register read-only
  if (addr < 12'h040) return 1'b1;
  hart = (int'(addr) - 'h40) / 'h20;
  offset = (int'(addr) - 'h40) % 'h20;
  if (hart >= NH || offset > 'h10) return 1'b1;
  return write;
endfunction

task automatic apb_access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                          output logic [31:0] rdata, output bit err);
  int waits = 0;
  bit in_reset;

  // Setup phase
  @(posedge clk);
  s_apb_psel <= 1'b1;
  s_apb_penable <= 1'b0;
  s_apb_pwrite <= write;
  s_apb_paddr <= addr;
  s_apb_pwdata <= wdata;

  // Access phase, held until pready
  @(posedge clk);
  s_apb_penable <= 1'b1;
  @(posedge clk);
  while (!s_apb_pready && waits < APB_WAIT_LIMIT) begin
    waits++;
    @(posedge clk);
  end
  if (!s_apb_pready)
    fail_check($sformatf("APB access to 0x%03h not completed after %0d wait states", addr, waits));
  rdata = s_apb_prdata;
  err = s_apb_pslverr;
  in_reset = !rst_n;
  s_apb_psel <= 1'b0;
  s_apb_penable <= 1'b0;
  s_apb_pwrite <= 1'b0;

  // Check the answer against the register map
  if (!in_reset)
    check(err == apb_error_expected(write, addr),
          $sformatf("APB %s of 0x%03h: pslverr %b against the register map", write ? "write" : "read",
                    addr, err));
  if (!write && (in_reset || err))
    check(rdata == 0, $sformatf("APB read of 0x%03h returned %h with pslverr %b in reset %b", addr,
                                rdata, err, in_reset));
  #1;
  if (write && !err && addr == `RBH_REG_CTRL)
    for (int h = 0; h < NH; h++) tm_en[h] = wdata[h];
endtask

task automatic apb_read(input logic [11:0] addr, output logic [31:0] data, output bit err);
  apb_access(1'b0, addr, 32'h0, data, err);
endtask

task automatic apb_write(input logic [11:0] addr, input logic [31:0] data, output bit err);
  logic [31:0] unused;
  apb_access(1'b1, addr, data, unused, err);
endtask

// Read a register and compare it with its expected value
task automatic apb_expect(input logic [11:0] addr, input logic [31:0] value, input bit err_expected,
                          input string what);
  logic [31:0] data;
  bit err;
  apb_read(addr, data, err);
  check(data === value && err === err_expected,
        $sformatf("APB read %s (0x%03h): data %h err %b, expected %h err %b", what, addr, data, err,
                  value, err_expected));
endtask
