// APB register checks
`include "rbh_defs.vh"

module rbh_csr_sva #(
    parameter NUM_HARTS = 1
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire                 s_apb_psel,
    input wire                 s_apb_penable,
    input wire                 s_apb_pwrite,
    input wire [         31:0] s_apb_prdata,
    input wire                 s_apb_pslverr,
    input wire                 m_irq,
    input wire [NUM_HARTS-1:0] tm_en,
    input wire [          2:0] err_reg,
    input wire                 irq_en_reg
);

  // Reads return zero in reset
  a_prdata_reset :
  assert property (@(posedge clk) !rst_n |-> s_apb_prdata == 32'd0);

  // Error response only in the access phase
  a_pslverr_access :
  assert property (@(posedge clk) disable iff (!rst_n)
        s_apb_pslverr |-> s_apb_psel && s_apb_penable);

  a_failed_read_zero :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_pslverr |-> s_apb_prdata == 32'd0);

  a_write_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
        s_apb_psel && s_apb_penable && s_apb_pwrite |-> s_apb_prdata == 32'd0);

  // Read data only in the access phase
  a_prdata_access :
  assert property (@(posedge clk) disable iff (!rst_n)
        s_apb_prdata != 32'd0 |-> s_apb_psel && s_apb_penable && !s_apb_pwrite);

  // Setup is followed by access
  a_apb_setup_access :
  assert property (@(posedge clk) disable iff (!rst_n)
        s_apb_psel && !s_apb_penable |=> s_apb_psel && s_apb_penable);

  // Interrupt follows enable and error bits
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) m_irq == (irq_en_reg && err_reg != 3'd0));

  a_irq_reset :
  assert property (@(posedge clk) !rst_n |=> !m_irq);

  a_tm_en_reset :
  assert property (@(posedge clk) !rst_n |=> tm_en == {NUM_HARTS{1'b1}});

endmodule

bind rbh_csr rbh_csr_sva #(
    .NUM_HARTS(NUM_HARTS)
) u_rbh_csr_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_apb_psel   (s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite (s_apb_pwrite),
    .s_apb_prdata (s_apb_prdata),
    .s_apb_pslverr(s_apb_pslverr),
    .m_irq        (m_irq),
    .tm_en        (tm_en),
    .err_reg      (err_reg),
    .irq_en_reg   (irq_en_reg)
);
