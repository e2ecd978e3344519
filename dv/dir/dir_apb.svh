// APB master

task automatic apb_access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                          output logic [31:0] rdata, output bit err);
  @(posedge clk);
  s_apb_psel <= 1'b1;
  s_apb_penable <= 1'b0;
  s_apb_pwrite <= write;
  s_apb_paddr <= addr;
  s_apb_pwdata <= wdata;
  @(posedge clk);
  s_apb_penable <= 1'b1;
  @(posedge clk);
  check(s_apb_pready === 1'b1, "APB pready low in the access phase");
  rdata = s_apb_prdata;
  err = s_apb_pslverr;
  s_apb_psel <= 1'b0;
  s_apb_penable <= 1'b0;
  s_apb_pwrite <= 1'b0;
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
