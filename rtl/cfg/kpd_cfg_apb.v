// APB slave of the configuration block
//
// Registers answer in the first access cycle. A RAM read is issued in the
// access phase and returns one cycle later, so it takes one wait state at
// least. Shadow accesses also wait while any COMMIT copy is pending or
// running, and an active-bank read waits for a cycle without a planner read.
`include "kpd_defs.vh"

module kpd_cfg_apb #(
    parameter CAUSES = `KPD_E_OVERBOOK_PCELL + 1
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       s_apb_psel,
    input  wire                       s_apb_penable,
    input  wire                       s_apb_pwrite,
    // byte address, bits 1:0 are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [               15:0] s_apb_paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [               31:0] s_apb_pwdata,
    input  wire [                3:0] s_apb_pstrb,
    output wire                       s_apb_pready,
    output wire [               31:0] s_apb_prdata,
    output wire                       s_apb_pslverr,
    input  wire                       copy_busy,
    input  wire [     `KPD_CELLS-1:0] copy_cells,
    input  wire [     `KPD_CELLS-1:0] commit_done,
    input  wire [     `KPD_CELLS-1:0] tick_pending,
    input  wire                       dp_busy,
    input  wire [                4:0] result_level,
    input  wire [               31:0] irq_status,
    input  wire [               31:0] irq_enable,
    input  wire [               31:0] busy_cycles,
    input  wire [      16*CAUSES-1:0] err_count,
    output wire                       ctrl_enable,
    output wire                       ctrl_dp_reset,
    output wire [     `KPD_CELLS-1:0] cell_enable,
    output wire [     `KPD_CELLS-1:0] cell_primary,
    output wire [   2*`KPD_CELLS-1:0] cell_band,
    output wire [     `KPD_CELLS-1:0] commit_bits,
    output wire [   6*`KPD_CELLS-1:0] m_max,
    output wire [   8*`KPD_CELLS-1:0] c_max,
    output wire [                4:0] n_cap,
    output wire [   4*`KPD_CELLS-1:0] n_cells,
    output wire [               31:0] irq_status_clear,
    output wire                       irq_enable_wr,
    output wire                       busy_cycles_wr,
    output wire [         CAUSES-1:0] err_count_clear,
    output wire [               31:0] wr_data,
    output wire                       sh_en,
    output wire                       sh_we,
    output wire [`KPD_CFG_ADDR_W-1:0] sh_addr,
    output wire [               31:0] sh_wdata,
    input  wire [               31:0] sh_rdata,
    input  wire                       act_plan_rd,
    output wire                       act_en,
    output wire [`KPD_CFG_ADDR_W-1:0] act_addr,
    input  wire [               31:0] act_rdata
);

  // address regions, paddr[15:12]
  localparam [3:0] REGION_REGS = 4'h0;
  localparam [3:0] REGION_SHADOW = 4'h1;
  localparam [3:0] REGION_ACTIVE = 4'h2;

  // register word index, paddr[7:2]
  localparam [5:0] IDX_ID = 6'd0;
  localparam [5:0] IDX_VERSION = 6'd1;
  localparam [5:0] IDX_CTRL = 6'd2;
  localparam [5:0] IDX_STATUS = 6'd3;
  localparam [3:0] GRP_CELL_CFG = 4'd1;
  localparam [5:0] IDX_COMMIT = 6'd8;
  localparam [3:0] GRP_M_MAX = 4'd3;
  localparam [3:0] GRP_C_MAX = 4'd4;
  localparam [5:0] IDX_N_CAP = 6'd20;
  localparam [3:0] GRP_N_CELLS = 4'd6;
  localparam [5:0] IDX_IRQ_STATUS = 6'd32;
  localparam [5:0] IDX_IRQ_ENABLE = 6'd33;
  localparam [5:0] IDX_RESULT_LEVEL = 6'd34;
  localparam [5:0] IDX_BUSY_CYCLES = 6'd35;
  localparam [1:0] GRP_ERR_COUNT = 2'd3;

  localparam [31:0] ID_VALUE = 32'h4B50_4443;
  localparam [31:0] VERSION_VALUE = 32'h0001_0000;

  // reset values of the limits, mu = 0 first
  localparam [23:0] M_MAX_RESET = {6'd20, 6'd22, 6'd36, 6'd44};
  localparam [31:0] C_MAX_RESET = {8'd32, 8'd48, 8'd56, 8'd56};
  localparam [4:0] N_CAP_RESET = 5'd4;

  reg  [             1:0] ctrl_reg;
  reg  [  `KPD_CELLS-1:0] cell_enable_reg;
  reg  [  `KPD_CELLS-1:0] cell_primary_reg;
  reg  [2*`KPD_CELLS-1:0] cell_band_reg;
  reg  [  `KPD_CELLS-1:0] commit_reg;
  reg  [6*`KPD_CELLS-1:0] m_max_reg;
  reg  [8*`KPD_CELLS-1:0] c_max_reg;
  reg  [             4:0] n_cap_reg;
  reg  [4*`KPD_CELLS-1:0] n_cells_reg;
  reg                     issued_reg;

  wire                    access;
  wire [             3:0] region;
  wire [             5:0] reg_index;
  wire [             1:0] reg_sub;
  wire                    in_regs;
  wire                    in_shadow;
  wire                    in_active;
  wire                    strobes_full;
  wire                    sh_rd_issue;
  wire                    act_rd_issue;
  wire                    done;
  wire                    error;
  wire                    reg_wr;

  reg  [            31:0] reg_rdata;
  reg                     reg_mapped;
  reg                     reg_writable;
  reg                     reg_value_bad;
  reg  [            31:0] read_data;
  reg                     done_mux;
  reg                     error_mux;

  assign access       = s_apb_psel & s_apb_penable & rst_n;
  assign region       = s_apb_paddr[15:12];
  assign reg_index    = s_apb_paddr[7:2];
  assign reg_sub      = s_apb_paddr[3:2];
  assign in_regs      = (region == REGION_REGS) & (s_apb_paddr[11:8] == 4'h0);
  assign in_shadow    = (region == REGION_SHADOW);
  assign in_active    = (region == REGION_ACTIVE);
  assign strobes_full = &s_apb_pstrb;

  integer cause_index;

  // register read mux and access rights
  always @* begin
    reg_rdata     = 32'd0;
    reg_mapped    = 1'b1;
    reg_writable  = 1'b1;
    reg_value_bad = 1'b0;
    if (reg_index[5:2] == GRP_CELL_CFG) begin
      reg_rdata[0]   = cell_enable_reg[reg_sub];
      reg_rdata[1]   = cell_primary_reg[reg_sub];
      reg_rdata[5:4] = cell_band_reg[2*reg_sub+:2];
    end else if (reg_index[5:2] == GRP_M_MAX) begin
      reg_rdata[5:0] = m_max_reg[6*reg_sub+:6];
      reg_value_bad  = |s_apb_pwdata[31:6];
    end else if (reg_index[5:2] == GRP_C_MAX) begin
      reg_rdata[7:0] = c_max_reg[8*reg_sub+:8];
    end else if (reg_index[5:2] == GRP_N_CELLS) begin
      reg_rdata[3:0] = n_cells_reg[4*reg_sub+:4];
    end else if ((reg_index[5:4] == GRP_ERR_COUNT) && ({28'd0, reg_index[3:0]} < CAUSES)) begin
      for (cause_index = 0; cause_index < CAUSES; cause_index = cause_index + 1) begin
        if (reg_index[3:0] == cause_index[3:0]) reg_rdata[15:0] = err_count[16*cause_index+:16];
      end
    end else begin
      case (reg_index)
        IDX_ID: begin
          reg_rdata    = ID_VALUE;
          reg_writable = 1'b0;
        end
        IDX_VERSION: begin
          reg_rdata    = VERSION_VALUE;
          reg_writable = 1'b0;
        end
        IDX_CTRL: reg_rdata[1:0] = ctrl_reg;
        IDX_STATUS: begin
          reg_rdata[3:0] = tick_pending;
          reg_rdata[7:4] = copy_cells;
          reg_rdata[8]   = dp_busy;
          reg_writable   = 1'b0;
        end
        IDX_COMMIT: reg_rdata[3:0] = commit_reg;
        IDX_N_CAP: reg_rdata[4:0] = n_cap_reg;
        IDX_IRQ_STATUS: reg_rdata = irq_status;
        IDX_IRQ_ENABLE: reg_rdata = irq_enable;
        IDX_RESULT_LEVEL: begin
          reg_rdata[4:0] = result_level;
          reg_writable   = 1'b0;
        end
        IDX_BUSY_CYCLES: reg_rdata = busy_cycles;
        default: reg_mapped = 1'b0;
      endcase
    end
  end

  // completion, error and read data per region
  always @* begin
    read_data = 32'd0;
    done_mux  = 1'b1;
    error_mux = 1'b0;
    if (in_regs) begin
      read_data = reg_rdata;
      error_mux = ~reg_mapped | (s_apb_pwrite & (~reg_writable | reg_value_bad));
    end else if (in_shadow) begin
      read_data = sh_rdata;
      if (s_apb_pwrite) begin
        error_mux = ~strobes_full;
        done_mux  = ~strobes_full | ~copy_busy;
      end else begin
        done_mux = ~copy_busy & issued_reg;
      end
    end else if (in_active) begin
      read_data = act_rdata;
      error_mux = s_apb_pwrite;
      done_mux  = s_apb_pwrite | issued_reg;
    end else begin
      error_mux = 1'b1;
    end
  end

  assign done          = access & done_mux;
  assign error         = error_mux;
  assign reg_wr        = done & s_apb_pwrite & ~error & in_regs;

  assign s_apb_pready  = done;
  assign s_apb_pslverr = done & error;
  assign s_apb_prdata  = (done & ~s_apb_pwrite) ? read_data : 32'd0;

  // RAM requests
  assign sh_rd_issue   = access & in_shadow & ~s_apb_pwrite & ~copy_busy & ~issued_reg;
  assign act_rd_issue  = access & in_active & ~s_apb_pwrite & ~issued_reg & ~act_plan_rd;

  assign sh_we         = access & in_shadow & s_apb_pwrite & strobes_full & ~copy_busy;
  assign sh_en         = sh_we | sh_rd_issue;
  assign sh_addr       = s_apb_paddr[11:2];
  assign sh_wdata      = s_apb_pwdata;
  assign act_en        = act_rd_issue;
  assign act_addr      = s_apb_paddr[11:2];

  always @(posedge clk) begin
    if (!rst_n) begin
      issued_reg <= 1'b0;
    end else begin
      issued_reg <= sh_rd_issue | act_rd_issue;
    end
  end

  // read-write registers
  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl_reg         <= 2'b00;
      cell_enable_reg  <= {`KPD_CELLS{1'b0}};
      cell_primary_reg <= {`KPD_CELLS{1'b0}};
      cell_band_reg    <= {(2 * `KPD_CELLS) {1'b0}};
      m_max_reg        <= M_MAX_RESET;
      c_max_reg        <= C_MAX_RESET;
      n_cap_reg        <= N_CAP_RESET;
      n_cells_reg      <= {(4 * `KPD_CELLS) {1'b0}};
    end else if (reg_wr) begin
      if (reg_index == IDX_CTRL) ctrl_reg <= s_apb_pwdata[1:0];
      if (reg_index[5:2] == GRP_CELL_CFG) begin
        cell_enable_reg[reg_sub]    <= s_apb_pwdata[0];
        cell_primary_reg[reg_sub]   <= s_apb_pwdata[1];
        cell_band_reg[2*reg_sub+:2] <= s_apb_pwdata[5:4];
      end
      if (reg_index[5:2] == GRP_M_MAX) m_max_reg[6*reg_sub+:6] <= s_apb_pwdata[5:0];
      if (reg_index[5:2] == GRP_C_MAX) c_max_reg[8*reg_sub+:8] <= s_apb_pwdata[7:0];
      if (reg_index == IDX_N_CAP) n_cap_reg <= s_apb_pwdata[4:0];
      if (reg_index[5:2] == GRP_N_CELLS) n_cells_reg[4*reg_sub+:4] <= s_apb_pwdata[3:0];
    end
  end

  // COMMIT is write-one-to-set and cleared by the end of the cell's copy.
  // A set in the cycle the copy ends wins, which at worst costs one more
  // copy of unchanged shadow words.
  always @(posedge clk) begin
    if (!rst_n) begin
      commit_reg <= {`KPD_CELLS{1'b0}};
    end else begin
      commit_reg <= (commit_reg & ~commit_done) |
          ((reg_wr && reg_index == IDX_COMMIT) ? s_apb_pwdata[`KPD_CELLS-1:0] : {`KPD_CELLS{1'b0}});
    end
  end

  // writes to the status block
  assign irq_status_clear = (reg_wr && reg_index == IDX_IRQ_STATUS) ? s_apb_pwdata : 32'd0;
  assign irq_enable_wr = reg_wr && reg_index == IDX_IRQ_ENABLE;
  assign busy_cycles_wr = reg_wr && reg_index == IDX_BUSY_CYCLES;
  assign wr_data = s_apb_pwdata;

  genvar cause;
  generate
    for (cause = 0; cause < CAUSES; cause = cause + 1) begin : g_err_clear
      assign err_count_clear[cause] = reg_wr && reg_index == {GRP_ERR_COUNT, cause[3:0]};
    end
  endgenerate

  assign ctrl_enable   = ctrl_reg[0];
  assign ctrl_dp_reset = ctrl_reg[1];
  assign cell_enable   = cell_enable_reg;
  assign cell_primary  = cell_primary_reg;
  assign cell_band     = cell_band_reg;
  assign commit_bits   = commit_reg;
  assign m_max         = m_max_reg;
  assign c_max         = c_max_reg;
  assign n_cap         = n_cap_reg;
  assign n_cells       = n_cells_reg;

endmodule
