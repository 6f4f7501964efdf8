// APB slave of the configuration block
//
// The address, access type, strobes and write data are decoded in the setup
// phase into registers, and the access phase works from those alone, so only
// psel and penable reach the registers and the read data in that cycle.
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
    output wire                       irq_status_wr,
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
  localparam [31:0] VERSION_VALUE = 32'h0100_0000;

  // reset values of the limits, mu = 0 first
  localparam [23:0] M_MAX_RESET = {6'd20, 6'd22, 6'd36, 6'd44};
  localparam [31:0] C_MAX_RESET = {8'd32, 8'd48, 8'd56, 8'd56};
  localparam [4:0] N_CAP_RESET = 5'd4;

  reg  [                1:0] ctrl_reg;
  reg  [     `KPD_CELLS-1:0] cell_enable_reg;
  reg  [     `KPD_CELLS-1:0] cell_primary_reg;
  reg  [   2*`KPD_CELLS-1:0] cell_band_reg;
  reg  [     `KPD_CELLS-1:0] commit_reg;
  reg  [   6*`KPD_CELLS-1:0] m_max_reg;
  reg  [   8*`KPD_CELLS-1:0] c_max_reg;
  reg  [                4:0] n_cap_reg;
  reg  [   4*`KPD_CELLS-1:0] n_cells_reg;
  reg                        issued_reg;

  // setup-phase decode
  reg  [`KPD_CFG_ADDR_W-1:0] word_addr_reg;
  reg                        write_reg;
  reg  [               31:0] wdata_reg;
  reg                        in_regs_reg;
  reg                        reg_write_reg;
  reg                        sh_read_reg;
  reg                        sh_write_reg;
  reg                        act_read_reg;
  reg                        error_reg;

  wire                       setup;
  wire [                3:0] region;
  wire [                5:0] setup_index;
  wire                       setup_in_regs;
  wire                       setup_in_shadow;
  wire                       setup_in_active;
  wire                       strobes_full;
  reg                        reg_mapped;
  reg                        reg_writable;
  reg                        reg_value_bad;
  reg                        setup_error;

  wire                       access;
  wire [                5:0] reg_index;
  wire [                1:0] reg_sub;
  wire                       sh_rd_issue;
  wire                       act_rd_issue;
  wire                       done;
  wire                       reg_wr;

  reg  [               31:0] reg_rdata;
  reg  [               31:0] read_data;
  wire [               31:0] read_out;
  reg                        done_mux;

  // setup phase
  assign setup           = s_apb_psel & ~s_apb_penable;
  assign region          = s_apb_paddr[15:12];
  assign setup_index     = s_apb_paddr[7:2];
  assign setup_in_regs   = (region == REGION_REGS) & (s_apb_paddr[11:8] == 4'h0);
  assign setup_in_shadow = (region == REGION_SHADOW);
  assign setup_in_active = (region == REGION_ACTIVE);
  assign strobes_full    = &s_apb_pstrb;

  // access rights of the register map
  always @* begin
    reg_mapped    = 1'b1;
    reg_writable  = 1'b1;
    reg_value_bad = 1'b0;
    if (setup_index[5:2] == GRP_M_MAX) begin
      reg_value_bad = |s_apb_pwdata[31:6];
    end else if ((setup_index[5:2] != GRP_CELL_CFG) && (setup_index[5:2] != GRP_C_MAX) &&
                 (setup_index[5:2] != GRP_N_CELLS) &&
                 !((setup_index[5:4] == GRP_ERR_COUNT) && ({28'd0, setup_index[3:0]} < CAUSES))) begin
      case (setup_index)
        IDX_ID, IDX_VERSION, IDX_STATUS, IDX_RESULT_LEVEL: reg_writable = 1'b0;
        IDX_CTRL, IDX_COMMIT, IDX_N_CAP: reg_mapped = 1'b1;
        IDX_IRQ_STATUS, IDX_IRQ_ENABLE, IDX_BUSY_CYCLES: reg_mapped = 1'b1;
        default: reg_mapped = 1'b0;
      endcase
    end
  end

  always @* begin
    if (setup_in_regs) begin
      setup_error = ~reg_mapped | (s_apb_pwrite & (~reg_writable | reg_value_bad));
    end else if (setup_in_shadow) begin
      setup_error = s_apb_pwrite & ~strobes_full;
    end else if (setup_in_active) begin
      setup_error = s_apb_pwrite;
    end else begin
      setup_error = 1'b1;
    end
  end

  // The decode is loaded in every setup phase, in reset too, because an
  // access phase may run on past the end of a reset. It needs no reset of
  // its own, since an access phase is always preceded by a setup phase.
  always @(posedge clk) begin
    if (setup) begin
      word_addr_reg <= s_apb_paddr[11:2];
      write_reg     <= s_apb_pwrite;
      wdata_reg     <= s_apb_pwdata;
      in_regs_reg   <= setup_in_regs;
      reg_write_reg <= setup_in_regs & s_apb_pwrite & ~setup_error;
      sh_read_reg   <= setup_in_shadow & ~s_apb_pwrite;
      sh_write_reg  <= setup_in_shadow & s_apb_pwrite & strobes_full;
      act_read_reg  <= setup_in_active & ~s_apb_pwrite;
      error_reg     <= setup_error;
    end
  end

  // access phase
  assign access    = s_apb_psel & s_apb_penable & rst_n;
  assign reg_index = word_addr_reg[5:0];
  assign reg_sub   = word_addr_reg[1:0];

  integer cause_index;

  // register read mux
  always @* begin
    reg_rdata = 32'd0;
    if (reg_index[5:2] == GRP_CELL_CFG) begin
      reg_rdata[0]   = cell_enable_reg[reg_sub];
      reg_rdata[1]   = cell_primary_reg[reg_sub];
      reg_rdata[5:4] = cell_band_reg[2*reg_sub+:2];
    end else if (reg_index[5:2] == GRP_M_MAX) begin
      reg_rdata[5:0] = m_max_reg[6*reg_sub+:6];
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
        IDX_ID: reg_rdata = ID_VALUE;
        IDX_VERSION: reg_rdata = VERSION_VALUE;
        IDX_CTRL: reg_rdata[1:0] = ctrl_reg;
        IDX_STATUS: begin
          reg_rdata[3:0] = tick_pending;
          reg_rdata[7:4] = copy_cells;
          reg_rdata[8]   = dp_busy;
        end
        IDX_COMMIT: reg_rdata[3:0] = commit_reg;
        IDX_N_CAP: reg_rdata[4:0] = n_cap_reg;
        IDX_IRQ_STATUS: reg_rdata = irq_status;
        IDX_IRQ_ENABLE: reg_rdata = irq_enable;
        IDX_RESULT_LEVEL: reg_rdata[4:0] = result_level;
        IDX_BUSY_CYCLES: reg_rdata = busy_cycles;
        default: reg_rdata = 32'd0;
      endcase
    end
  end

  // completion and read data per access kind
  always @* begin
    read_data = 32'd0;
    done_mux  = 1'b1;
    if (in_regs_reg) begin
      read_data = reg_rdata;
    end else if (sh_read_reg) begin
      read_data = sh_rdata;
      done_mux  = ~copy_busy & issued_reg;
    end else if (sh_write_reg) begin
      done_mux = ~copy_busy;
    end else if (act_read_reg) begin
      read_data = act_rdata;
      done_mux  = issued_reg;
    end
  end

  assign done          = access & done_mux;
  assign reg_wr        = access & reg_write_reg;

  assign s_apb_pready  = done;
  assign s_apb_pslverr = done & error_reg;
  // Read data is masked by registers first and by access last, because
  // psel and penable arrive late in the cycle.
  assign read_out      = (done_mux & ~write_reg) ? read_data : 32'd0;
  assign s_apb_prdata  = access ? read_out : 32'd0;

  // RAM requests
  assign sh_rd_issue   = access & sh_read_reg & ~copy_busy & ~issued_reg;
  assign act_rd_issue  = access & act_read_reg & ~issued_reg & ~act_plan_rd;

  assign sh_we         = access & sh_write_reg & ~copy_busy;
  assign sh_en         = sh_we | sh_rd_issue;
  assign sh_addr       = word_addr_reg;
  assign sh_wdata      = wdata_reg;
  assign act_en        = act_rd_issue;
  assign act_addr      = word_addr_reg;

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
      if (reg_index == IDX_CTRL) ctrl_reg <= wdata_reg[1:0];
      if (reg_index[5:2] == GRP_CELL_CFG) begin
        cell_enable_reg[reg_sub]    <= wdata_reg[0];
        cell_primary_reg[reg_sub]   <= wdata_reg[1];
        cell_band_reg[2*reg_sub+:2] <= wdata_reg[5:4];
      end
      if (reg_index[5:2] == GRP_M_MAX) m_max_reg[6*reg_sub+:6] <= wdata_reg[5:0];
      if (reg_index[5:2] == GRP_C_MAX) c_max_reg[8*reg_sub+:8] <= wdata_reg[7:0];
      if (reg_index == IDX_N_CAP) n_cap_reg <= wdata_reg[4:0];
      if (reg_index[5:2] == GRP_N_CELLS) n_cells_reg[4*reg_sub+:4] <= wdata_reg[3:0];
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
          ((reg_wr && reg_index == IDX_COMMIT) ? wdata_reg[`KPD_CELLS-1:0] : {`KPD_CELLS{1'b0}});
    end
  end

  // writes to the status block
  assign irq_status_wr = reg_wr && reg_index == IDX_IRQ_STATUS;
  assign irq_enable_wr = reg_wr && reg_index == IDX_IRQ_ENABLE;
  assign busy_cycles_wr = reg_wr && reg_index == IDX_BUSY_CYCLES;
  assign wr_data = wdata_reg;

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
