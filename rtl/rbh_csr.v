// APB control and status registers
`include "rbh_defs.vh"

module rbh_csr #(
    parameter NUM_HARTS = 1
) (
    input wire clk,
    input wire rst_n,

    // APB slave
    input  wire                       s_apb_psel,
    input  wire                       s_apb_penable,
    input  wire                       s_apb_pwrite,
    input  wire [`RBH_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [               31:0] s_apb_pwdata,
    output wire [               31:0] s_apb_prdata,
    output wire                       s_apb_pready,
    output wire                       s_apb_pslverr,

    // controls
    output wire [NUM_HARTS-1:0] tm_en,
    output wire [         31:0] seed0,
    output wire [         31:0] seed1,
    output wire                 m_irq,

    // status and event capture
    input wire [             NUM_HARTS-1:0] tx_active,
    input wire [             NUM_HARTS-1:0] tx_aborted,
    input wire [             NUM_HARTS-1:0] evt_commit,
    input wire [             NUM_HARTS-1:0] evt_abort,
    input wire [NUM_HARTS*`RBH_CAUSE_W-1:0] evt_cause,
    input wire [ NUM_HARTS*`RBH_CODE_W-1:0] evt_code,
    input wire [ NUM_HARTS*`RBH_LINE_W-1:0] evt_line,
    input wire [                       2:0] proto_err
);

  localparam DATA_W = 32;
  localparam [23:0] ID_MAGIC = 24'h524248;
  localparam [3:0] ID_VERSION = 4'd1;
  localparam [3:0] ID_HARTS = NUM_HARTS[3:0];

  localparam CTRL_IRQ_EN_BIT = 8;
  localparam STATUS_ABORTED_LSB = 4;
  localparam ERR_W = 3;

  localparam [DATA_W-1:0] SEED0_RESET = 32'h9E3779B9;
  localparam [DATA_W-1:0] SEED1_RESET = 32'h7F4A7C15;

  localparam HART_SHIFT = $clog2(`RBH_REG_HART_STRIDE);
  localparam integer HART_SPAN = NUM_HARTS * `RBH_REG_HART_STRIDE;
  localparam [`RBH_APB_ADDR_W-1:0] HART_END = `RBH_REG_HART_BASE + HART_SPAN[`RBH_APB_ADDR_W-1:0];
  localparam [`RBH_APB_ADDR_W-1:0] HART_OFFSET_MASK = `RBH_REG_HART_STRIDE - 1;

  localparam CAUSE_CODE_LSB = 8;
  localparam ADDR_HI_W = `RBH_PA_W - DATA_W;
  localparam LINE_LO_W = DATA_W - `RBH_LINE_OFF_W;

  // Read select, one bit per register
  localparam SEL_ID = 0;
  localparam SEL_CTRL = 1;
  localparam SEL_STATUS = 2;
  localparam SEL_ERR = 3;
  localparam SEL_SEED0 = 4;
  localparam SEL_SEED1 = 5;
  localparam SEL_HART_BASE = 6;
  localparam SEL_H_CAUSE = 0;
  localparam SEL_H_ADDR_LO = 1;
  localparam SEL_H_ADDR_HI = 2;
  localparam SEL_H_ABORTS = 3;
  localparam SEL_H_COMMITS = 4;
  localparam SEL_H_W = 5;
  localparam SEL_W = SEL_HART_BASE + NUM_HARTS * SEL_H_W;

  reg     [             NUM_HARTS-1:0] tm_en_reg;
  reg                                  irq_en_reg;
  reg     [                 ERR_W-1:0] err_reg;
  reg     [                DATA_W-1:0] seed0_reg;
  reg     [                DATA_W-1:0] seed1_reg;
  reg     [                 SEL_W-1:0] read_sel_reg;
  reg                                  slverr_reg;

  reg     [NUM_HARTS*`RBH_CAUSE_W-1:0] cause_reg;
  reg     [ NUM_HARTS*`RBH_CODE_W-1:0] code_reg;
  reg     [ NUM_HARTS*`RBH_LINE_W-1:0] line_reg;
  reg     [      NUM_HARTS*DATA_W-1:0] aborts_reg;
  reg     [      NUM_HARTS*DATA_W-1:0] commits_reg;

  reg     [                 SEL_W-1:0] read_sel;
  reg                                  mapped;
  reg                                  read_only;
  reg     [                DATA_W-1:0] read_data;

  wire                                 setup;
  wire                                 write_fire;
  wire                                 access_err;
  wire                                 in_hart_block;
  wire    [       `RBH_APB_ADDR_W-1:0] hart_rel;
  wire    [       `RBH_APB_ADDR_W-1:0] hart_offset;
  wire    [       `RBH_APB_ADDR_W-1:0] hart_index;
  wire    [                DATA_W-1:0] status_value;
  wire    [                 ERR_W-1:0] err_clear;

  integer                              h;

  // Decode the address
  assign setup = s_apb_psel & ~s_apb_penable;
  assign in_hart_block = (s_apb_paddr >= `RBH_REG_HART_BASE) && (s_apb_paddr < HART_END);
  assign hart_rel = s_apb_paddr - `RBH_REG_HART_BASE;
  assign hart_offset = hart_rel & HART_OFFSET_MASK;
  assign hart_index = hart_rel >> HART_SHIFT;

  // Collect status bits
  // The commit-point cycle still counts as active, but the sequencer is idle
  // in the next cycle, so the commit event marks the hart active there.
  assign status_value = {
    {(DATA_W - STATUS_ABORTED_LSB - NUM_HARTS) {1'b0}},
    tx_aborted,
    {(STATUS_ABORTED_LSB - NUM_HARTS) {1'b0}},
    tx_active | evt_commit
  };

  // Select the addressed register
  always @(*) begin
    read_sel  = {SEL_W{1'b0}};
    mapped    = 1'b1;
    read_only = 1'b1;
    case (s_apb_paddr)
      `RBH_REG_ID: begin
        read_sel[SEL_ID] = 1'b1;
      end
      `RBH_REG_CTRL: begin
        read_only = 1'b0;
        read_sel[SEL_CTRL] = 1'b1;
      end
      `RBH_REG_STATUS: begin
        read_sel[SEL_STATUS] = 1'b1;
      end
      `RBH_REG_ERR: begin
        read_only = 1'b0;
        read_sel[SEL_ERR] = 1'b1;
      end
      `RBH_REG_SEED0: begin
        read_only = 1'b0;
        read_sel[SEL_SEED0] = 1'b1;
      end
      `RBH_REG_SEED1: begin
        read_only = 1'b0;
        read_sel[SEL_SEED1] = 1'b1;
      end
      default: begin
        mapped = 1'b0;
      end
    endcase

    for (h = 0; h < NUM_HARTS; h = h + 1) begin
      if (in_hart_block && hart_index == h[`RBH_APB_ADDR_W-1:0]) begin
        mapped = 1'b1;
        case (hart_offset)
          `RBH_REG_H_CAUSE: read_sel[SEL_HART_BASE+h*SEL_H_W+SEL_H_CAUSE] = 1'b1;
          `RBH_REG_H_ADDR_LO: read_sel[SEL_HART_BASE+h*SEL_H_W+SEL_H_ADDR_LO] = 1'b1;
          `RBH_REG_H_ADDR_HI: read_sel[SEL_HART_BASE+h*SEL_H_W+SEL_H_ADDR_HI] = 1'b1;
          `RBH_REG_H_ABORTS: read_sel[SEL_HART_BASE+h*SEL_H_W+SEL_H_ABORTS] = 1'b1;
          `RBH_REG_H_COMMITS: read_sel[SEL_HART_BASE+h*SEL_H_W+SEL_H_COMMITS] = 1'b1;
          default: mapped = 1'b0;
        endcase
      end
    end
  end

  // A misaligned address matches no register, so it fails as unmapped.
  assign access_err = ~mapped | (s_apb_pwrite & read_only);
  assign write_fire = s_apb_psel & s_apb_penable & s_apb_pwrite & ~access_err;

  // Register the select and error in the setup phase
  // The address is stable from setup to access, so only the decode moves
  // into the setup cycle. The data is taken from the registers in the
  // access cycle, which sees an event of the setup cycle.
  always @(posedge clk) begin
    if (!rst_n) begin
      read_sel_reg <= {SEL_W{1'b0}};
      slverr_reg   <= 1'b0;
    end else begin
      slverr_reg <= setup & access_err;
      if (setup && !s_apb_pwrite && !access_err) begin
        read_sel_reg <= read_sel;
      end else begin
        read_sel_reg <= {SEL_W{1'b0}};
      end
    end
  end

  // Read the selected register in the access cycle
  always @(*) begin
    read_data = {DATA_W{1'b0}};
    if (read_sel_reg[SEL_ID]) begin
      read_data = read_data | {ID_MAGIC, ID_VERSION, ID_HARTS};
    end
    if (read_sel_reg[SEL_CTRL]) begin
      read_data[NUM_HARTS-1:0] = read_data[NUM_HARTS-1:0] | tm_en_reg;
      read_data[CTRL_IRQ_EN_BIT] = read_data[CTRL_IRQ_EN_BIT] | irq_en_reg;
    end
    if (read_sel_reg[SEL_STATUS]) begin
      read_data = read_data | status_value;
    end
    if (read_sel_reg[SEL_ERR]) begin
      read_data[ERR_W-1:0] = read_data[ERR_W-1:0] | err_reg;
    end
    if (read_sel_reg[SEL_SEED0]) begin
      read_data = read_data | seed0_reg;
    end
    if (read_sel_reg[SEL_SEED1]) begin
      read_data = read_data | seed1_reg;
    end

    for (h = 0; h < NUM_HARTS; h = h + 1) begin
      if (read_sel_reg[SEL_HART_BASE+h*SEL_H_W+SEL_H_CAUSE]) begin
        read_data[`RBH_CAUSE_W-1:0] = read_data[`RBH_CAUSE_W-1:0] |
            cause_reg[h*`RBH_CAUSE_W+:`RBH_CAUSE_W];
        read_data[CAUSE_CODE_LSB+:`RBH_CODE_W] = read_data[CAUSE_CODE_LSB+:`RBH_CODE_W] |
            code_reg[h*`RBH_CODE_W+:`RBH_CODE_W];
      end
      if (read_sel_reg[SEL_HART_BASE+h*SEL_H_W+SEL_H_ADDR_LO]) begin
        read_data = read_data | {line_reg[h*`RBH_LINE_W+:LINE_LO_W], {`RBH_LINE_OFF_W{1'b0}}};
      end
      if (read_sel_reg[SEL_HART_BASE+h*SEL_H_W+SEL_H_ADDR_HI]) begin
        read_data[ADDR_HI_W-1:0] = read_data[ADDR_HI_W-1:0] |
            line_reg[h*`RBH_LINE_W+LINE_LO_W+:ADDR_HI_W];
      end
      if (read_sel_reg[SEL_HART_BASE+h*SEL_H_W+SEL_H_ABORTS]) begin
        read_data = read_data | aborts_reg[h*DATA_W+:DATA_W];
      end
      if (read_sel_reg[SEL_HART_BASE+h*SEL_H_W+SEL_H_COMMITS]) begin
        read_data = read_data | commits_reg[h*DATA_W+:DATA_W];
      end
    end
  end

  // Write control and seeds
  always @(posedge clk) begin
    if (!rst_n) begin
      tm_en_reg  <= {NUM_HARTS{1'b1}};
      irq_en_reg <= 1'b0;
      seed0_reg  <= SEED0_RESET;
      seed1_reg  <= SEED1_RESET;
    end else if (write_fire) begin
      case (s_apb_paddr)
        `RBH_REG_CTRL: begin
          tm_en_reg  <= s_apb_pwdata[NUM_HARTS-1:0];
          irq_en_reg <= s_apb_pwdata[CTRL_IRQ_EN_BIT];
        end
        `RBH_REG_SEED0: seed0_reg <= s_apb_pwdata;
        `RBH_REG_SEED1: seed1_reg <= s_apb_pwdata;
        default: ;
      endcase
    end
  end

  // Clear and set error bits
  // A new error wins over a write-one-to-clear of the same bit in the same
  // cycle, so no error can be lost.
  assign err_clear = (write_fire && s_apb_paddr == `RBH_REG_ERR) ? s_apb_pwdata[ERR_W-1:0] :
        {ERR_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      err_reg <= {ERR_W{1'b0}};
    end else begin
      err_reg <= (err_reg & ~err_clear) | proto_err;
    end
  end

  // Capture events per hart
  genvar g;
  generate
    for (g = 0; g < NUM_HARTS; g = g + 1) begin : g_hart
      always @(posedge clk) begin
        if (!rst_n) begin
          cause_reg[g*`RBH_CAUSE_W+:`RBH_CAUSE_W] <= `RBH_CAUSE_NONE;
          code_reg[g*`RBH_CODE_W+:`RBH_CODE_W]    <= {`RBH_CODE_W{1'b0}};
          line_reg[g*`RBH_LINE_W+:`RBH_LINE_W]    <= {`RBH_LINE_W{1'b0}};
          aborts_reg[g*DATA_W+:DATA_W]            <= {DATA_W{1'b0}};
        end else if (evt_abort[g]) begin
          cause_reg[g*`RBH_CAUSE_W+:`RBH_CAUSE_W] <= evt_cause[g*`RBH_CAUSE_W+:`RBH_CAUSE_W];
          code_reg[g*`RBH_CODE_W+:`RBH_CODE_W]    <= evt_code[g*`RBH_CODE_W+:`RBH_CODE_W];
          line_reg[g*`RBH_LINE_W+:`RBH_LINE_W]    <= evt_line[g*`RBH_LINE_W+:`RBH_LINE_W];
          aborts_reg[g*DATA_W+:DATA_W]            <= aborts_reg[g*DATA_W+:DATA_W] + 1'b1;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          commits_reg[g*DATA_W+:DATA_W] <= {DATA_W{1'b0}};
        end else if (evt_commit[g]) begin
          commits_reg[g*DATA_W+:DATA_W] <= commits_reg[g*DATA_W+:DATA_W] + 1'b1;
        end
      end
    end
  endgenerate

  // Drive outputs
  assign s_apb_prdata = rst_n ? read_data : {DATA_W{1'b0}};
  assign s_apb_pready = 1'b1;
  assign s_apb_pslverr = slverr_reg;
  assign tm_en = tm_en_reg;
  assign seed0 = seed0_reg;
  assign seed1 = seed1_reg;
  assign m_irq = rst_n & irq_en_reg & (|err_reg);

endmodule
