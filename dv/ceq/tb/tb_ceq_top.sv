// kpd_ceq_top testbench: replays a stimulus file and writes a trace of the ports
`include "kpd_ceq_defs.vh"

module tb_ceq_top;

  localparam int HANG_CYCLES = 4000;
  localparam int QUIESCE_LIMIT = 200000;

  logic                            clk = 1'b0;
  logic                            rst_n = 1'b0;

  logic                            s_apb_psel = 1'b0;
  logic                            s_apb_penable = 1'b0;
  logic                            s_apb_pwrite = 1'b0;
  logic [     `KPD_CEQ_ADDR_W-1:0] s_apb_paddr = '0;
  logic [                    31:0] s_apb_pwdata = '0;
  logic                            s_apb_pready;
  logic [                    31:0] s_apb_prdata;
  logic                            s_apb_pslverr;

  logic                            s_axis_re_tvalid = 1'b0;
  logic                            s_axis_re_tready;
  logic [ `KPD_CEQ_RE_TDATA_W-1:0] s_axis_re_tdata = '0;
  logic [ `KPD_CEQ_RE_TUSER_W-1:0] s_axis_re_tuser = '0;
  logic                            s_axis_re_tlast = 1'b0;

  logic                            m_axis_llr_tvalid;
  logic                            m_axis_llr_tready = 1'b1;
  logic [`KPD_CEQ_LLR_TDATA_W-1:0] m_axis_llr_tdata;
  logic [`KPD_CEQ_LLR_TUSER_W-1:0] m_axis_llr_tuser;
  logic                            m_axis_llr_tlast;

  logic                            irq;

  always #1 clk = ~clk;

  kpd_ceq_top u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_apb_psel       (s_apb_psel),
      .s_apb_penable    (s_apb_penable),
      .s_apb_pwrite     (s_apb_pwrite),
      .s_apb_paddr      (s_apb_paddr),
      .s_apb_pwdata     (s_apb_pwdata),
      .s_apb_pstrb      (4'hf),
      .s_apb_pprot      (3'd0),
      .s_apb_pready     (s_apb_pready),
      .s_apb_prdata     (s_apb_prdata),
      .s_apb_pslverr    (s_apb_pslverr),
      .s_axis_re_tvalid (s_axis_re_tvalid),
      .s_axis_re_tready (s_axis_re_tready),
      .s_axis_re_tdata  (s_axis_re_tdata),
      .s_axis_re_tuser  (s_axis_re_tuser),
      .s_axis_re_tlast  (s_axis_re_tlast),
      .m_axis_llr_tvalid(m_axis_llr_tvalid),
      .m_axis_llr_tready(m_axis_llr_tready),
      .m_axis_llr_tdata (m_axis_llr_tdata),
      .m_axis_llr_tuser (m_axis_llr_tuser),
      .m_axis_llr_tlast (m_axis_llr_tlast),
      .irq              (irq)
  );

  // command queues of the three threads

  byte                            apb_kind             [$];
  int                             apb_arg              [$];
  logic [                   31:0] apb_addr             [$];
  logic [                   31:0] apb_data             [$];

  byte                            re_kind              [$];
  int                             re_arg               [$];
  int                             re_arg2              [$];
  logic [`KPD_CEQ_RE_TUSER_W-1:0] re_user              [$];
  logic                           re_last              [$];
  logic [`KPD_CEQ_RE_TDATA_W-1:0] re_data              [$];

  byte                            rdy_kind             [$];
  int                             rdy_arg              [$];

  int                             max_cycles = 1000000;

  task automatic push_all(input byte kind, input int arg, input int arg2);
    apb_kind.push_back(kind);
    apb_arg.push_back(arg);
    apb_addr.push_back(arg2);
    apb_data.push_back(0);
    re_kind.push_back(kind);
    re_arg.push_back(arg);
    re_arg2.push_back(arg2);
    re_user.push_back('0);
    re_last.push_back(1'b0);
    re_data.push_back('0);
    rdy_kind.push_back(kind);
    rdy_arg.push_back(arg);
  endtask

  task automatic load(input string path);
    int                              fd;
    int                              n;
    int                              a;
    int                              b;
    logic  [                   31:0] addr;
    logic  [                   31:0] data;
    logic  [`KPD_CEQ_RE_TUSER_W-1:0] user;
    logic                            last;
    logic  [`KPD_CEQ_RE_TDATA_W-1:0] tdata;
    string                           line;
    string                           sub;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open stimulus %s", path);
    while (!$feof(
        fd
    )) begin
      line = "";
      void'($fgets(line, fd));
      if (line.len() < 1) continue;
      case (line.getc(
          0
      ))
        "H": n = $sscanf(line, "H %d", max_cycles);
        "A": begin
          case (line.getc(
              2
          ))
            "W": begin
              n = $sscanf(line, "A W %h %h", addr, data);
              a = 0;
            end
            "R": begin
              n = $sscanf(line, "A R %h %d", addr, a);
              data = '0;
            end
            default: begin
              n = $sscanf(line, "A I %d", a);
              addr = '0;
              data = '0;
            end
          endcase
          apb_kind.push_back(line.getc(2));
          apb_arg.push_back(a);
          apb_addr.push_back(addr);
          apb_data.push_back(data);
        end
        "S": begin
          if (line.getc(2) == "B") begin
            n = $sscanf(line, "S B %d %h %d %h", a, user, last, tdata);
          end else begin
            n = $sscanf(line, "S I %d", a);
            user = '0;
            last = 1'b0;
            tdata = '0;
          end
          re_kind.push_back(line.getc(2));
          re_arg.push_back(a);
          re_arg2.push_back(0);
          re_user.push_back(user);
          re_last.push_back(last);
          re_data.push_back(tdata);
        end
        "R": begin
          n = $sscanf(line, "R %s %d", sub, a);
          rdy_kind.push_back(sub.getc(0));
          rdy_arg.push_back(a);
        end
        "Y": begin
          n = $sscanf(line, "Y %d", a);
          push_all("Y", a, 0);
        end
        "Q": begin
          n = $sscanf(line, "Q %d", a);
          push_all("Q", a, 0);
        end
        "X": begin
          n = $sscanf(line, "X %d %d", a, b);
          push_all("X", a, b);
        end
        "E": push_all("E", 0, 0);
        default: ;
      endcase
    end
    $fclose(fd);
  endtask

  // trace and monitor

  int                                trace_fd;
  int                                apb_quiet = 0;
  longint                            cycle = 0;
  int                                tb_errors = 0;

  logic                              apb_fire = 1'b0;
  logic                              in_fire = 1'b0;

  int                                waiting = 0;
  int                                released = 0;
  int                                idle_run = 0;
  int                                hang_run = 0;

  logic                              in_reset = 1'b0;
  longint                            reset_start = 0;
  logic                              in_stall = 1'b0;
  longint                            in_stall_start = 0;
  logic                              out_stall = 1'b0;
  longint                            out_stall_start = 0;

  logic                              held = 1'b0;
  logic   [`KPD_CEQ_LLR_TDATA_W-1:0] held_data;
  logic   [`KPD_CEQ_LLR_TUSER_W-1:0] held_user;
  logic                              held_last;

  task automatic tb_error(input string text);
    tb_errors++;
    $fdisplay(trace_fd, "ERR %0d %s", cycle, text);
    $display("tb_ceq_top: cycle %0d: %s", cycle, text);
  endtask

  always @(posedge clk) begin
    apb_fire = 1'b0;
    in_fire  = 1'b0;
    if (!rst_n) begin
      if (!in_reset) begin
        in_reset    = 1'b1;
        reset_start = cycle;
      end
      if (cycle > reset_start) begin
        if (s_axis_re_tready || m_axis_llr_tvalid || s_apb_pready || irq) begin
          tb_error($sformatf(
                   "port active during reset: tready %0d tvalid %0d pready %0d irq %0d",
                   s_axis_re_tready,
                   m_axis_llr_tvalid,
                   s_apb_pready,
                   irq
                   ));
        end
      end
      held     = 1'b0;
      in_stall = 1'b0;
      idle_run = 0;
      hang_run = 0;
    end else begin
      if (in_reset) begin
        in_reset = 1'b0;
        $fdisplay(trace_fd, "RST %0d %0d", reset_start, cycle - 1);
      end

      // APB
      if (s_apb_psel && s_apb_penable) begin
        if (!s_apb_pready) tb_error("pready low in an access phase");
        apb_fire = s_apb_pready;
        if (s_apb_pready && s_apb_pwrite) begin
          $fdisplay(trace_fd, "AW %0d %03h %08h %0d", cycle, s_apb_paddr, s_apb_pwdata,
                    s_apb_pslverr);
        end else if (s_apb_pready) begin
          $fdisplay(trace_fd, "AR %0d %03h %08h %0d %0d %0d", cycle, s_apb_paddr, s_apb_prdata,
                    s_apb_pslverr, apb_quiet, irq);
        end
      end

      // RE stream
      if (s_axis_re_tvalid && s_axis_re_tready) begin
        in_fire = 1'b1;
        $fdisplay(trace_fd, "IN %0d %08h %0d %0h", cycle, s_axis_re_tuser, s_axis_re_tlast,
                  s_axis_re_tdata);
      end
      if (s_axis_re_tvalid && !s_axis_re_tready) begin
        if (!in_stall) in_stall_start = cycle;
        in_stall = 1'b1;
      end else if (in_stall) begin
        in_stall = 1'b0;
        $fdisplay(trace_fd, "SI %0d %0d", in_stall_start, cycle - 1);
      end

      // LLR stream and its stability
      if (held) begin
        if (!m_axis_llr_tvalid) tb_error("m_axis_llr_tvalid dropped before tready");
        else if (m_axis_llr_tdata !== held_data || m_axis_llr_tuser !== held_user ||
                 m_axis_llr_tlast !== held_last)
          tb_error("m_axis_llr payload changed while tvalid high and tready low");
      end
      held      = m_axis_llr_tvalid && !m_axis_llr_tready;
      held_data = m_axis_llr_tdata;
      held_user = m_axis_llr_tuser;
      held_last = m_axis_llr_tlast;
      if ($isunknown({m_axis_llr_tvalid, s_axis_re_tready, s_apb_pready, irq}))
        tb_error("unknown value on a handshake output");
      if (m_axis_llr_tvalid && m_axis_llr_tready) begin
        $fdisplay(trace_fd, "OUT %0d %08h %0d %024h", cycle, m_axis_llr_tuser, m_axis_llr_tlast,
                  m_axis_llr_tdata);
      end
      if (!m_axis_llr_tready) begin
        if (!out_stall) out_stall_start = cycle;
        out_stall = 1'b1;
      end else if (out_stall) begin
        out_stall = 1'b0;
        $fdisplay(trace_fd, "OR %0d %0d", out_stall_start, cycle - 1);
      end

      // quiescence and hang watchdog
      idle_run = (s_axis_re_tvalid || m_axis_llr_tvalid) ? 0 : idle_run + 1;
      if (s_axis_re_tvalid && !s_axis_re_tready && m_axis_llr_tready && !m_axis_llr_tvalid)
        hang_run++;
      else hang_run = 0;
      if (hang_run > HANG_CYCLES) begin
        tb_error($sformatf(
                 "watchdog: RE beat not taken for %0d cycles with the output idle", hang_run));
        finish_run();
      end
    end
    if (cycle > max_cycles) begin
      tb_error($sformatf("watchdog: %0d cycles", cycle));
      finish_run();
    end

    // barrier release
    if (waiting == 3) begin
      waiting = 0;
      released++;
      idle_run = 0;
    end
    cycle++;
  end

  task automatic barrier();
    int ticket;
    ticket = released;
    waiting++;
    while (released == ticket) @(negedge clk);
  endtask

  task automatic quiesce(input int n);
    int spent;
    spent = 0;
    while (idle_run < n) begin
      @(negedge clk);
      spent++;
      if (spent > QUIESCE_LIMIT) begin
        tb_error("watchdog: the streams never went quiet");
        finish_run();
      end
    end
  endtask

  // APB thread

  task automatic apb_thread();
    int i;
    for (i = 0; i < apb_kind.size(); i++) begin
      case (apb_kind[i])
        "W", "R": begin
          s_apb_psel    = 1'b1;
          s_apb_penable = 1'b0;
          s_apb_pwrite  = apb_kind[i] == "W";
          s_apb_paddr   = apb_addr[i][`KPD_CEQ_ADDR_W-1:0];
          s_apb_pwdata  = apb_data[i];
          apb_quiet     = apb_arg[i];
          @(negedge clk);
          s_apb_penable = 1'b1;
          do @(negedge clk); while (!apb_fire);
          s_apb_psel    = 1'b0;
          s_apb_penable = 1'b0;
        end
        "I": repeat (apb_arg[i]) @(negedge clk);
        "Y", "E": barrier();
        "Q": begin
          barrier();
          quiesce(apb_arg[i]);
        end
        "X": begin
          barrier();
          repeat (apb_arg[i] - (apb_addr[i] != 0 ? 1 : 0)) @(negedge clk);
        end
        default: ;
      endcase
    end
  endtask

  // RE stream thread, which also drives the reset

  task automatic re_thread();
    int i;
    for (i = 0; i < re_kind.size(); i++) begin
      case (re_kind[i])
        "B": begin
          repeat (re_arg[i]) @(negedge clk);
          s_axis_re_tvalid = 1'b1;
          s_axis_re_tuser  = re_user[i];
          s_axis_re_tlast  = re_last[i];
          s_axis_re_tdata  = re_data[i];
          do @(negedge clk); while (!in_fire);
          s_axis_re_tvalid = 1'b0;
        end
        "I": repeat (re_arg[i]) @(negedge clk);
        "Y", "E": barrier();
        "Q": begin
          barrier();
          quiesce(re_arg[i]);
        end
        "X": begin
          barrier();
          rst_n = 1'b0;
          repeat (re_arg[i]) @(negedge clk);
          rst_n = 1'b1;
        end
        default: ;
      endcase
    end
  endtask

  // tready pattern thread

  task automatic ready_thread();
    int i;
    for (i = 0; i < rdy_kind.size(); i++) begin
      case (rdy_kind[i])
        "L", "H": begin
          m_axis_llr_tready = rdy_kind[i] == "H";
          repeat (rdy_arg[i]) @(negedge clk);
          m_axis_llr_tready = 1'b1;
        end
        "Y", "E": barrier();
        "Q": begin
          m_axis_llr_tready = 1'b1;
          barrier();
          quiesce(rdy_arg[i]);
        end
        "X": begin
          m_axis_llr_tready = 1'b1;
          barrier();
          repeat (rdy_arg[i]) @(negedge clk);
        end
        default:  ;
      endcase
    end
  endtask

  task automatic finish_run();
    $fdisplay(trace_fd, "END %0d", cycle);
    $fclose(trace_fd);
    if (tb_errors != 0) $fatal(1, "tb_ceq_top: %0d testbench errors", tb_errors);
    $finish;
  endtask

  initial begin
    string stim_path;
    string trace_path;
    if (!$value$plusargs("stim=%s", stim_path)) $fatal(1, "no +stim=FILE");
    if (!$value$plusargs("trace=%s", trace_path)) $fatal(1, "no +trace=FILE");
    load(stim_path);
    trace_fd = $fopen(trace_path, "w");
    if (trace_fd == 0) $fatal(1, "cannot write trace %s", trace_path);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    fork
      apb_thread();
      re_thread();
      ready_thread();
    join
    finish_run();
  end

endmodule
