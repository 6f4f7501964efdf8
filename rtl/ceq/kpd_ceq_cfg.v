// Registers, CORESET descriptors, COMMIT copy, counters and interrupt of kpd_ceq
//
// Every APB access completes in its first access cycle. The setup phase
// decodes the address into registers, so the access phase adds only psel and
// penable to the write enables and the read mux. Software sees the shadow bank
// of the cell settings and descriptors, all in flops, and commit_take copies
// one cell's shadow bank to its active bank in a single cycle.
`include "kpd_ceq_defs.vh"

module kpd_ceq_cfg (
    input  wire                                          clk,
    input  wire                                          rst_n,
    input  wire                                          s_apb_psel,
    input  wire                                          s_apb_penable,
    input  wire                                          s_apb_pwrite,
    // byte address, bits 1:0 are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                   `KPD_CEQ_ADDR_W-1:0] s_apb_paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                                  31:0] s_apb_pwdata,
    // every write is a whole word and the protection type is not checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                                   3:0] s_apb_pstrb,
    input  wire [                                   2:0] s_apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                                          s_apb_pready,
    output wire [                                  31:0] s_apb_prdata,
    output wire                                          s_apb_pslverr,
    output wire                                          ctrl_enable,
    output wire [                  `KPD_CEQ_SIGMA_W-1:0] noise_floor,
    output wire [`KPD_CEQ_CELLS*`KPD_CEQ_CELL_CFG_W-1:0] cell_active,
    output wire [    `KPD_CEQ_DESCS*`KPD_CEQ_DESC_W-1:0] desc_active,
    output wire [                    `KPD_CEQ_CELLS-1:0] commit_pending,
    input  wire [                    `KPD_CEQ_CELLS-1:0] commit_take,
    input  wire [                    `KPD_CEQ_CELLS-1:0] run_open,
    input  wire [                    `KPD_CEQ_CELLS-1:0] update_pending,
    input  wire [                    `KPD_CEQ_CELLS-1:0] ev_dropped,
    input  wire [                    `KPD_CEQ_CELLS-1:0] ev_framing,
    input  wire [                    `KPD_CEQ_CELLS-1:0] ev_overlap,
    input  wire [                    `KPD_CEQ_CELLS-1:0] ev_floor,
    input  wire [                                   2:0] ev_saturated,
    input  wire [                   `KPD_CEQ_CELL_W-1:0] ev_saturated_cell,
    input  wire [   `KPD_CEQ_CELLS*`KPD_CEQ_SIGMA_W-1:0] noise_est,
    input  wire [   `KPD_CEQ_CELLS*`KPD_CEQ_SCALE_W-1:0] scale_mant,
    input  wire [   `KPD_CEQ_CELLS*`KPD_CEQ_SHIFT_W-1:0] scale_shift,
    output wire                                          irq
);

  localparam CELLS = `KPD_CEQ_CELLS;
  localparam CORESETS = `KPD_CEQ_CORESETS;
  localparam DESCS = `KPD_CEQ_DESCS;
  localparam DESC_W = `KPD_CEQ_DESC_W;
  localparam CELL_W = `KPD_CEQ_CELL_CFG_W;
  localparam DESC_WORDS = 4 * DESCS;
  localparam DESC_SPAN = 256;
  localparam CELL_WORDS = 16;
  localparam IRQ_BITS = `KPD_CEQ_IRQ_BITS;

  localparam [15:0] COUNT16_MAX = 16'hFFFF;
  localparam [31:0] COUNT32_MAX = 32'hFFFF_FFFF;

  // cell settings reset value, CELL_CFG 0
  localparam [CELL_W-1:0] CELL_RESET = {`KPD_CEQ_NOISE_INIT_RESET, `KPD_CEQ_LLR_SCALE_RESET, 7'd0};

  // setup-phase decode
  reg  [                    9:0] word_addr_reg;
  reg  [                   31:0] wdata_reg;
  reg                            global_reg;
  reg                            cell_reg;
  reg                            desc_reg;
  reg                            reg_write_reg;
  reg                            error_reg;
  reg                            read_enable_reg;

  wire                           setup;
  wire                           setup_global;
  wire                           setup_cell;
  wire                           setup_desc;
  reg                            setup_writable;
  wire                           setup_mapped;

  // registers
  reg                            ctrl_enable_reg;
  reg  [           IRQ_BITS-1:0] irq_status_reg;
  reg  [           IRQ_BITS-1:0] irq_enable_reg;
  reg  [              CELLS-1:0] commit_reg;
  reg  [                   31:0] noise_floor_reg;
  reg                            irq_reg;

  // access phase
  wire                           access;
  wire                           reg_wr;
  wire [    `KPD_CEQ_ADDR_W-1:0] global_addr;
  wire [    `KPD_CEQ_CELL_W-1:0] cell_sel;
  wire [                    5:0] cell_offset;
  wire [                    7:0] desc_word_index;
  wire                           global_wr;
  wire                           cell_wr;
  wire                           desc_wr;

  reg  [                   31:0] global_rdata;
  wire [CELLS*CELL_WORDS*32-1:0] cell_words;
  wire [                   31:0] cell_rdata;
  wire [      DESC_WORDS*32-1:0] desc_words;
  wire [                   31:0] desc_rdata;
  reg  [                   31:0] read_data;

  wire [           IRQ_BITS-1:0] irq_events;
  wire [           IRQ_BITS-1:0] irq_status_next;
  wire [           IRQ_BITS-1:0] irq_enable_next;

  // setup phase
  assign setup = s_apb_psel & ~s_apb_penable;
  assign setup_global = (s_apb_paddr[11:8] == 4'h0) & (s_apb_paddr[7:5] == 3'd0);
  assign setup_cell   = (s_apb_paddr[11:8] == 4'h1) & ({s_apb_paddr[5:2], 2'b00} <= `KPD_CEQ_CR_SATURATED);
  assign setup_desc = (s_apb_paddr[11:10] == 2'b01) & (s_apb_paddr[9:8] != 2'b11);
  assign setup_mapped = setup_global | setup_cell | setup_desc;

  always @* begin
    setup_writable = 1'b1;
    if (setup_global) begin
      case ({
        s_apb_paddr[11:2], 2'b00
      })
        `KPD_CEQ_REG_ID, `KPD_CEQ_REG_VERSION, `KPD_CEQ_REG_STATUS: setup_writable = 1'b0;
        default: setup_writable = 1'b1;
      endcase
    end else if (setup_cell) begin
      setup_writable = ({s_apb_paddr[5:2], 2'b00} != `KPD_CEQ_CR_NOISE_EST) &&
          ({s_apb_paddr[5:2], 2'b00} != `KPD_CEQ_CR_NOISE_SCALE);
    end
  end

  // The decode is loaded in every setup phase, in reset too, because an
  // access phase may follow right after the end of a reset. It needs no reset
  // of its own, since an access phase is always preceded by a setup phase.
  always @(posedge clk) begin
    if (setup) begin
      word_addr_reg <= s_apb_paddr[11:2];
      wdata_reg     <= s_apb_pwdata;
      global_reg    <= setup_global;
      cell_reg      <= setup_cell;
      desc_reg      <= setup_desc;
      reg_write_reg <= s_apb_pwrite & setup_mapped & setup_writable;
      error_reg     <= ~setup_mapped | (s_apb_pwrite & ~setup_writable);
    end
  end

  // The cycle after a setup phase is its access phase, as there are no wait
  // states, and only a reset can hold an access phase longer. The read data
  // is enabled from this register rather than from psel and penable, so no
  // path runs from the APB inputs to prdata.
  always @(posedge clk) begin
    read_enable_reg <= (setup & ~s_apb_pwrite) |
        (read_enable_reg & s_apb_psel & s_apb_penable & ~rst_n);
  end

  // access phase
  assign access          = s_apb_psel & s_apb_penable & rst_n;
  assign reg_wr          = access & reg_write_reg;
  assign global_addr     = {word_addr_reg, 2'b00};
  assign cell_sel        = word_addr_reg[5:4];
  assign cell_offset     = {word_addr_reg[3:0], 2'b00};
  assign desc_word_index = word_addr_reg[7:0];
  assign global_wr       = reg_wr & global_reg;
  assign cell_wr         = reg_wr & cell_reg;
  assign desc_wr         = reg_wr & desc_reg;

  // global registers
  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl_enable_reg <= 1'b0;
      irq_enable_reg  <= {IRQ_BITS{1'b0}};
      noise_floor_reg <= `KPD_CEQ_FLOOR_RESET;
    end else if (global_wr) begin
      if (global_addr == `KPD_CEQ_REG_CTRL) ctrl_enable_reg <= wdata_reg[0];
      if (global_addr == `KPD_CEQ_REG_IRQ_ENABLE) irq_enable_reg <= wdata_reg[IRQ_BITS-1:0];
      if (global_addr == `KPD_CEQ_REG_NOISE_FLOOR) noise_floor_reg <= wdata_reg;
    end
  end

  // COMMIT is write-one-to-set and cleared by the copy. A set in the cycle
  // of the copy wins, because that write was not yet there for the copy.
  always @(posedge clk) begin
    if (!rst_n) begin
      commit_reg <= {CELLS{1'b0}};
    end else begin
      commit_reg <= (commit_reg & ~commit_take) |
          ((global_wr && global_addr == `KPD_CEQ_REG_COMMIT) ? wdata_reg[CELLS-1:0] : {CELLS{1'b0}});
    end
  end

  // interrupt status, a new event beats a clear of the same bit
  assign irq_events[`KPD_CEQ_IRQ_DROPPED] = |ev_dropped;
  assign irq_events[`KPD_CEQ_IRQ_FRAMING] = |ev_framing;
  assign irq_events[`KPD_CEQ_IRQ_OVERLAP] = |ev_overlap;
  assign irq_events[`KPD_CEQ_IRQ_FLOOR] = |ev_floor;
  assign irq_events[`KPD_CEQ_IRQ_COMMIT] = |commit_take;

  assign irq_status_next = ((global_wr && global_addr == `KPD_CEQ_REG_IRQ_STATUS) ?
                            (irq_status_reg & ~wdata_reg[IRQ_BITS-1:0]) : irq_status_reg) |
      irq_events;
  assign irq_enable_next = (global_wr && global_addr == `KPD_CEQ_REG_IRQ_ENABLE) ?
      wdata_reg[IRQ_BITS-1:0] : irq_enable_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_status_reg <= {IRQ_BITS{1'b0}};
      irq_reg        <= 1'b0;
    end else begin
      irq_status_reg <= irq_status_next;
      irq_reg        <= |(irq_status_next & irq_enable_next);
    end
  end

  // cell settings and counters
  genvar c;
  generate
    for (c = 0; c < CELLS; c = c + 1) begin : g_cell
      reg  [CELL_W-1:0] shadow_reg;
      reg  [CELL_W-1:0] active_reg;
      reg  [      15:0] dropped_reg;
      reg  [      15:0] framing_reg;
      reg  [      15:0] overlap_reg;
      reg  [      31:0] saturated_reg;
      wire              selected = cell_wr && (cell_sel == c);
      wire [       2:0] saturated_add;
      wire [       3:0] saturated_low;
      wire [      28:0] saturated_high;
      wire              saturated_full;

      always @(posedge clk) begin
        if (!rst_n) begin
          shadow_reg <= CELL_RESET;
        end else if (selected) begin
          if (cell_offset == `KPD_CEQ_CR_CELL_CFG) begin
            shadow_reg[`KPD_CEQ_C_ENABLE]   <= wdata_reg[0];
            shadow_reg[`KPD_CEQ_C_ANTENNAS] <= wdata_reg[2:1];
            shadow_reg[`KPD_CEQ_C_ALPHA]    <= wdata_reg[6:3];
          end
          if (cell_offset == `KPD_CEQ_CR_LLR_SCALE) begin
            shadow_reg[`KPD_CEQ_C_LLR_SCALE] <= wdata_reg[`KPD_CEQ_SCALE_W-1:0];
          end
          if (cell_offset == `KPD_CEQ_CR_NOISE_INIT) shadow_reg[`KPD_CEQ_C_NOISE_INIT] <= wdata_reg;
        end
      end

      // the copy takes the shadow as it stood before this cycle's write
      always @(posedge clk) begin
        if (!rst_n) begin
          active_reg <= CELL_RESET;
        end else if (commit_take[c]) begin
          active_reg <= shadow_reg;
        end
      end

      // saturating counters, any write clears and wins over an event
      always @(posedge clk) begin
        if (!rst_n || (selected && cell_offset == `KPD_CEQ_CR_DROPPED)) begin
          dropped_reg <= 16'd0;
        end else if (ev_dropped[c] && dropped_reg != COUNT16_MAX) begin
          dropped_reg <= dropped_reg + 16'd1;
        end
      end

      always @(posedge clk) begin
        if (!rst_n || (selected && cell_offset == `KPD_CEQ_CR_FRAMING)) begin
          framing_reg <= 16'd0;
        end else if (ev_framing[c] && framing_reg != COUNT16_MAX) begin
          framing_reg <= framing_reg + 16'd1;
        end
      end

      always @(posedge clk) begin
        if (!rst_n || (selected && cell_offset == `KPD_CEQ_CR_OVERLAP)) begin
          overlap_reg <= 16'd0;
        end else if (ev_overlap[c] && overlap_reg != COUNT16_MAX) begin
          overlap_reg <= overlap_reg + 16'd1;
        end
      end

      // The upper bits and their increment come from the register alone, so
      // only a three-bit add and a select follow the event inputs.
      assign saturated_add  = (ev_saturated_cell == c) ? ev_saturated : 3'd0;
      assign saturated_low  = {1'b0, saturated_reg[2:0]} + {1'b0, saturated_add};
      assign saturated_high = saturated_reg[31:3] + 29'd1;
      assign saturated_full = &saturated_reg[31:3];

      always @(posedge clk) begin
        if (!rst_n || (selected && cell_offset == `KPD_CEQ_CR_SATURATED)) begin
          saturated_reg <= 32'd0;
        end else if (saturated_low[3] && saturated_full) begin
          saturated_reg <= COUNT32_MAX;
        end else if (saturated_low[3]) begin
          saturated_reg <= {saturated_high, saturated_low[2:0]};
        end else begin
          saturated_reg[2:0] <= saturated_low[2:0];
        end
      end

      // words as software reads them back
      assign cell_words[CELL_WORDS*32*c+8*`KPD_CEQ_CR_CELL_CFG+:32] = {
        25'd0,
        shadow_reg[`KPD_CEQ_C_ALPHA],
        shadow_reg[`KPD_CEQ_C_ANTENNAS],
        shadow_reg[`KPD_CEQ_C_ENABLE]
      };
      assign cell_words[CELL_WORDS*32*c+8*`KPD_CEQ_CR_LLR_SCALE+:32] = {
        16'd0, shadow_reg[`KPD_CEQ_C_LLR_SCALE]
      };
      assign cell_words[CELL_WORDS*32*c+8*`KPD_CEQ_CR_NOISE_INIT+:32] = shadow_reg[`KPD_CEQ_C_NOISE_INIT];
      assign cell_words[CELL_WORDS*32*c+8*`KPD_CEQ_CR_NOISE_EST+:32] = noise_est[`KPD_CEQ_SIGMA_W*c+:`KPD_CEQ_SIGMA_W];
      assign cell_words[CELL_WORDS*32*c+8*`KPD_CEQ_CR_NOISE_SCALE+:32] = {
        10'd0,
        scale_shift[`KPD_CEQ_SHIFT_W*c+:`KPD_CEQ_SHIFT_W],
        scale_mant[`KPD_CEQ_SCALE_W*c+:`KPD_CEQ_SCALE_W]
      };
      assign cell_words[CELL_WORDS*32*c+8*`KPD_CEQ_CR_DROPPED+:32] = {16'd0, dropped_reg};
      assign cell_words[CELL_WORDS*32*c+8*`KPD_CEQ_CR_FRAMING+:32] = {16'd0, framing_reg};
      assign cell_words[CELL_WORDS*32*c+8*`KPD_CEQ_CR_OVERLAP+:32] = {16'd0, overlap_reg};
      assign cell_words[CELL_WORDS*32*c+8*`KPD_CEQ_CR_SATURATED+:32] = saturated_reg;
      assign cell_words[CELL_WORDS*32*(c+1)-1:CELL_WORDS*32*c+8*`KPD_CEQ_CR_SATURATED+32] = {
        (CELL_WORDS * 32 - 8 * `KPD_CEQ_CR_SATURATED - 32) {1'b0}
      };

      assign cell_active[CELL_W*c+:CELL_W] = active_reg;
    end
  endgenerate

  // descriptors, four words each
  genvar d;
  generate
    for (d = 0; d < DESCS; d = d + 1) begin : g_desc
      localparam [5:0] DESC_INDEX = d;
      localparam DESC_CELL = d / CORESETS;
      reg  [           DESC_W-1:0] shadow_reg;
      reg  [           DESC_W-1:0] active_reg;
      wire                         selected = desc_wr && (desc_word_index[7:2] == DESC_INDEX);
      wire [`KPD_CEQ_BITMAP_W-1:0] bitmap = shadow_reg[`KPD_CEQ_D_BITMAP];

      always @(posedge clk) begin
        if (!rst_n) begin
          shadow_reg <= {DESC_W{1'b0}};
        end else if (selected) begin
          case (desc_word_index[1:0])
            2'd0: begin
              shadow_reg[`KPD_CEQ_D_VALID]  <= wdata_reg[0];
              shadow_reg[`KPD_CEQ_D_REF]    <= wdata_reg[1];
              shadow_reg[`KPD_CEQ_D_GRAN]   <= wdata_reg[2];
              shadow_reg[`KPD_CEQ_D_WIDTH]  <= wdata_reg[4:3];
              shadow_reg[`KPD_CEQ_D_DUR]    <= wdata_reg[6:5];
              shadow_reg[`KPD_CEQ_D_BUNDLE] <= wdata_reg[8:7];
              shadow_reg[`KPD_CEQ_D_NID]    <= wdata_reg[31:16];
            end
            2'd1: begin
              shadow_reg[`KPD_CEQ_D_BWP_START] <= wdata_reg[`KPD_CEQ_BWP_START_W-1:0];
              shadow_reg[`KPD_CEQ_D_FIRST_PRB] <= wdata_reg[16+:`KPD_CEQ_PRB_W];
            end
            2'd2: shadow_reg[`KPD_CEQ_D_BITMAP] <= {bitmap[44:32], wdata_reg};
            default: shadow_reg[`KPD_CEQ_D_BITMAP] <= {wdata_reg[12:0], bitmap[31:0]};
          endcase
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          active_reg <= {DESC_W{1'b0}};
        end else if (commit_take[DESC_CELL]) begin
          active_reg <= shadow_reg;
        end
      end

      // words as software reads them back
      assign desc_words[128*d+:32] = {
        shadow_reg[`KPD_CEQ_D_NID],
        7'd0,
        shadow_reg[`KPD_CEQ_D_BUNDLE],
        shadow_reg[`KPD_CEQ_D_DUR],
        shadow_reg[`KPD_CEQ_D_WIDTH],
        shadow_reg[`KPD_CEQ_D_GRAN],
        shadow_reg[`KPD_CEQ_D_REF],
        shadow_reg[`KPD_CEQ_D_VALID]
      };
      assign desc_words[128*d+32+:32] = {
        7'd0, shadow_reg[`KPD_CEQ_D_FIRST_PRB], 4'd0, shadow_reg[`KPD_CEQ_D_BWP_START]
      };
      assign desc_words[128*d+64+:32] = bitmap[31:0];
      assign desc_words[128*d+96+:32] = {19'd0, bitmap[44:32]};

      assign desc_active[DESC_W*d+:DESC_W] = active_reg;
    end
  endgenerate

  // read mux
  always @* begin
    case (global_addr)
      `KPD_CEQ_REG_ID: global_rdata = `KPD_CEQ_ID_VALUE;
      `KPD_CEQ_REG_VERSION: global_rdata = `KPD_CEQ_VERSION_VALUE;
      `KPD_CEQ_REG_CTRL: global_rdata = {31'd0, ctrl_enable_reg};
      `KPD_CEQ_REG_STATUS: global_rdata = {20'd0, commit_reg, update_pending, run_open};
      `KPD_CEQ_REG_IRQ_STATUS: global_rdata = {{(32 - IRQ_BITS) {1'b0}}, irq_status_reg};
      `KPD_CEQ_REG_IRQ_ENABLE: global_rdata = {{(32 - IRQ_BITS) {1'b0}}, irq_enable_reg};
      `KPD_CEQ_REG_COMMIT: global_rdata = {{(32 - CELLS) {1'b0}}, commit_reg};
      `KPD_CEQ_REG_NOISE_FLOOR: global_rdata = noise_floor_reg;
      default: global_rdata = 32'd0;
    endcase
  end

  assign cell_rdata = cell_words[32*word_addr_reg[5:0]+:32];
  // Words past the last descriptor read as zero, so every index has a word.
  wire [DESC_SPAN*32-1:0] desc_span = {{((DESC_SPAN - DESC_WORDS) * 32) {1'b0}}, desc_words};

  assign desc_rdata = desc_span[32*desc_word_index+:32];

  always @* begin
    read_data = 32'd0;
    if (global_reg) read_data = global_rdata;
    else if (cell_reg) read_data = cell_rdata;
    else if (desc_reg) read_data = desc_rdata;
  end

  // APB response
  assign s_apb_pready   = access;
  assign s_apb_pslverr  = access & error_reg;
  assign s_apb_prdata   = read_enable_reg ? read_data : 32'd0;

  // outputs
  assign ctrl_enable    = ctrl_enable_reg;
  assign noise_floor    = {noise_floor_reg[31:1], noise_floor_reg[0] | ~|noise_floor_reg};
  assign commit_pending = commit_reg;
  assign irq            = irq_reg & rst_n;

endmodule
