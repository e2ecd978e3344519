// MESI snoop answer table
`include "rbh_defs.vh"

module rbh_coh_mesi (
    input  wire                 snoop_inv,
    input  wire                 line_present,
    input  wire                 line_dirty,
    input  wire                 write_set_live,
    input  wire                 read_set_sig,
    input  wire                 wbuf_hit,
    input  wire                 wbuf_has_data,
    input  wire                 wbuf_clean_copy,
    input  wire                 dropped,
    output reg  [`RBH_ST_W-1:0] final_state,
    output reg                  data_array,
    output reg                  data_wbuf,
    output reg                  upd_valid,
    output reg                  upd_inv
);

  always @* begin
    final_state = `RBH_ST_I;
    data_array  = 1'b0;
    data_wbuf   = 1'b0;
    upd_valid   = 1'b0;
    upd_inv     = 1'b0;

    // Answer a live write-set line with its clean copy, if any
    if (!dropped && line_present && write_set_live) begin
      upd_valid = 1'b1;
      upd_inv   = 1'b1;
      data_wbuf = wbuf_hit & wbuf_clean_copy;

      // Downgrade or invalidate a present line, M supplies data
    end else if (!dropped && line_present) begin
      upd_valid   = 1'b1;
      upd_inv     = snoop_inv;
      data_array  = line_dirty;
      final_state = snoop_inv ? `RBH_ST_I : `RBH_ST_S;

      // Answer an absent line from the wbuf and the signature
    end else if (!dropped) begin
      data_wbuf   = wbuf_hit & wbuf_has_data;
      final_state = (!snoop_inv && read_set_sig) ? `RBH_ST_S : `RBH_ST_I;
    end
  end

endmodule
