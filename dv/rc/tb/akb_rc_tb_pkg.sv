// Top-level testbench classes for akb_rc
package akb_rc_tb_pkg;
  timeunit 1ns; timeprecision 1ps;

  // scenario generator and encoder model
  import "DPI-C" function int rc_env_open(
    input string case_path,
    input int unsigned seed
  );
  import "DPI-C" function int rc_env_param(input string name);
  import "DPI-C" function void rc_env_reset();
  import "DPI-C" function int rc_env_next_action(
    output bit [127:0] data,
    output bit [383:0] cfg,
    output int arg0,
    output int arg1
  );
  import "DPI-C" function int rc_env_wait_done(
    input int kind,
    input int stream
  );
  import "DPI-C" function void rc_env_req_taken();
  import "DPI-C" function void rc_env_cmd_done(
    input int op,
    input int stream,
    input int refused
  );
  import "DPI-C" function int rc_env_next_act(
    output bit [31:0] act,
    output bit last
  );
  import "DPI-C" function void rc_env_on_sqp(input bit [127:0] sqp);
  import "DPI-C" function void rc_env_on_mbqp(
    input bit [63:0] mbqp,
    input bit last,
    input longint cycle
  );
  import "DPI-C" function int rc_env_next_stat(
    input longint cycle,
    output bit [63:0] rec,
    output int measure
  );
  import "DPI-C" function void rc_env_on_report(input bit [255:0] rpt);
  import "DPI-C" function int rc_env_busy();
  import "DPI-C" function int rc_env_act_count_slices(
    input int error,
    input int late
  );
  import "DPI-C" function string rc_env_state();
  import "DPI-C" function string rc_env_target(input int index);

  // reference model
  import "DPI-C" function void rc_model_reset(
    input int num_streams,
    input int slices_in_flight
  );
  import "DPI-C" function void rc_model_commit(
    input int stream,
    input bit [383:0] cfg
  );
  import "DPI-C" function int rc_model_init(input int stream);
  import "DPI-C" function void rc_model_abandon(input int stream);
  import "DPI-C" function void rc_model_flush_all();
  import "DPI-C" function int rc_model_read(input int stream);
  import "DPI-C" function void rc_model_refuse(input int stream);
  import "DPI-C" function void rc_model_request(input bit [127:0] req);
  import "DPI-C" function void rc_model_activity(
    input bit [31:0] act,
    input int last
  );
  import "DPI-C" function void rc_model_stat(input bit [63:0] rec);
  import "DPI-C" function int rc_model_check_sqp(input bit [127:0] sqp);
  import "DPI-C" function int rc_model_check_mbqp(
    input bit [63:0] mbqp,
    input int last
  );
  import "DPI-C" function int rc_model_check_rpt(input bit [255:0] rpt);
  import "DPI-C" function string rc_model_error();
  import "DPI-C" function int rc_model_finish();
  import "DPI-C" function int rc_model_pending();
  import "DPI-C" function int rc_model_failures();
  import "DPI-C" function int rc_model_undecided_stream();
  import "DPI-C" function void rc_model_orders(
    output int unsigned marked,
    output int unsigned unmarked,
    output int unsigned either
  );
  import "DPI-C" function int unsigned rc_model_err_bits();
  import "DPI-C" function void rc_model_clear_err(input int unsigned bits);
  import "DPI-C" function void rc_model_edge(input longint cycle);
  import "DPI-C" function int rc_model_check_err_first(input int unsigned value);
  import "DPI-C" function int unsigned rc_model_counter(input int index);
  import "DPI-C" function void rc_model_write_counter(
    input int index,
    input int unsigned value
  );

  // register map
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegVersion = 12'h004;
  localparam logic [11:0] RegCtrl = 12'h008;
  localparam logic [11:0] RegStatus = 12'h00C;
  localparam logic [11:0] RegErr = 12'h010;
  localparam logic [11:0] RegErrFirst = 12'h014;
  localparam logic [11:0] RegIrqEn = 12'h018;
  localparam logic [11:0] RegParams = 12'h01C;
  localparam logic [11:0] RegCmd = 12'h020;
  localparam logic [11:0] RegCfgGen = 12'h024;
  localparam logic [11:0] RegCfg0 = 12'h040;
  localparam logic [11:0] RegCounter0 = 12'h080;
  localparam int NumCounters = 7;
  localparam string CounterNames[NumCounters] = '{
      "CNT_REQUESTS",
      "CNT_PICTURES",
      "CNT_RECORDS",
      "CNT_LOST",
      "CNT_UNDERFLOWS",
      "CNT_OVERFLOWS",
      "CNT_STUFFING"
  };
  localparam string ErrNames[13] = '{
      "REQ_STREAM",
      "REQ_DISABLED",
      "REQ_TYPE",
      "REQ_RANGE",
      "REQ_ORDER",
      "ACT_COUNT",
      "STAT_LOST",
      "STAT_STRAY",
      "STAT_MBCOUNT",
      "STAT_ABORTED",
      "CMD_REFUSED",
      "CPB_UNDERFLOW",
      "BOUND_UNMET"
  };
  localparam logic [31:0] ErrMask = 32'h0000_1FFF;
  localparam int CmdLimit = 16;
  localparam logic [31:0] ErrFirstMask = 32'h8000_FF0F;

  // The request unit needs a few cycles to check and dispatch a slice,
  // which the decision target leaves out. A later slice's decision is
  // therefore judged only when its request was taken this many cycles
  // before the first QP beat of the slice before it.
  localparam int DecisionLead = 32;

  // slices named before a later slice in its decision lines
  localparam int SlicesNamed = 4;

  // unit-size classes of the short-tail table
  localparam int UnitClasses = 7;
  localparam string UnitClassNames[UnitClasses] = '{"1", "2", "3..7", "8", "16", "32", "other"};
  localparam string ModeNames[4] = '{"cqp", "cbr", "vbr", "cqp"};

  // bits of each CFG word that the stream configuration defines
  localparam logic [31:0] CfgMasks[12] = '{
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h3FFF_FFFF,
      32'h00FF_FFFF,
      32'h7FFF_FFFF,
      32'hFFFF_FFFF,
      32'h7F7F_7F7F,
      32'h7F7F_7F7F,
      32'h7F7F_7F7F
  };

  // actions of the scenario generator
  localparam int ActDone = 0;
  localparam int ActReq = 1;
  localparam int ActCmd = 2;
  localparam int ActWait = 3;
  localparam int WaitStream = 0;
  localparam int WaitAll = 1;
  localparam int OpCommit = 1;
  localparam int OpInit = 2;
  localparam int OpAbandon = 3;
  localparam int OpFlushAll = 4;
  localparam int OpRead = 5;

  // command outcomes of cg_rc_cmd besides the ops done
  localparam int CommitBusy = 8;
  localparam int RefusedBusy = 9;
  localparam int RefusedStream = 10;
  localparam int RefusedOp0 = 11;
  localparam int RefusedOp6 = 12;
  localparam int RefusedOp7 = 13;

  // A slice as the monitor sees it, from its request to its last QP beat
  typedef struct {
    int     stream;
    int     mode;
    int     unit;
    int     mbs;
    int     first_mb;
    bit     first;
    bit     held;
    longint req_cycle;
    longint start;
    int     last_unit;
  } rc_slice_seen;

  // A counter access in cycle H + offset of a port event in cycle H
  typedef struct {
    int offset;
    bit write;
  } rc_probe;

  // Run options from plusargs
  class rc_options;
    string       case_path       = "";
    string       case_name       = "";
    int unsigned seed            = 1;
    string       test            = "mix";
    int          gap_pct         = 20;
    int          bp_pct          = 20;
    longint      max_cycles      = 4_000_000;
    int          stall_cycles    = 30_000;
    int          max_errors      = 3;
    int          resets          = 0;
    int          busy_commit_pct = 0;
    int          early_cmd_pct   = 0;

    function void load();
      void'($value$plusargs("CASE=%s", case_path));
      void'($value$plusargs("SEED=%d", seed));
      void'($value$plusargs("TEST=%s", test));
      void'($value$plusargs("GAP_PCT=%d", gap_pct));
      void'($value$plusargs("BP_PCT=%d", bp_pct));
      void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
      void'($value$plusargs("STALL_CYCLES=%d", stall_cycles));
      void'($value$plusargs("MAX_ERRORS=%d", max_errors));
      void'($value$plusargs("RESETS=%d", resets));
      void'($value$plusargs("BUSY_COMMIT_PCT=%d", busy_commit_pct));
      void'($value$plusargs("EARLY_CMD_PCT=%d", early_cmd_pct));
      case_name = case_path;
      for (int i = case_path.len() - 1; i >= 0; i--) begin
        if (case_path[i] == "/") begin
          case_name = case_path.substr(i + 1, case_path.len() - 1);
          break;
        end
      end
    endfunction
  endclass

  // Failure accounting shared by every component. A missed rate figure is
  // kept apart from the other failures, so that a coverage run whose only
  // failures are rate misses can still count its hits.
  class rc_log;
    static int errors = 0;
    static int rate_misses = 0;
    static int max_errors = 3;
    static bit stop_requested = 0;

    static function void fail(string text);
      errors++;
      $error("TB FAIL: %s", text);
      if (errors >= max_errors) stop_requested = 1;
    endfunction

    static function void rate_miss(string text);
      rate_misses++;
      $display("TB RATE MISS: %s", text);
    endfunction

    static function void note(string text);
      $display("TB NOTE: %s", text);
    endfunction
  endclass

  // Worst value of one port measurement against its limit
  class rc_figure;
    string  name;
    longint limit;
    longint worst;
    longint worst_cycle;
    longint samples;

    function new(string name, longint limit);
      this.name  = name;
      this.limit = limit;
    endfunction

    function void add(longint value, longint cycle);
      samples++;
      if (value > worst) begin
        worst = value;
        worst_cycle = cycle;
      end
    endfunction

    function void print();
      if (samples != 0)
        $display("TARGET %s %0d %0d %s", name, worst, limit, worst <= limit ? "pass" : "fail");
    endfunction

  endclass

  // Cover points of the test plan
  class rc_coverage;
    int mode;
    int picture;
    int error_bit;
    int outcome;

    covergroup cg_rc_plan;
      cp_mode: coverpoint mode {bins cqp = {0}; bins cbr = {1}; bins vbr = {2};}
      cp_picture: coverpoint picture {bins i = {0}; bins p = {1}; bins b = {2}; bins idr = {3};}
      x_mode_picture: cross cp_mode, cp_picture;
    endgroup

    covergroup cg_rc_err;
      cp_bit: coverpoint error_bit {
        bins req_stream = {0};
        bins req_disabled = {1};
        bins req_type = {2};
        bins req_range = {3};
        bins req_order = {4};
        bins act_count = {5};
        bins stat_lost = {6};
        bins stat_stray = {7};
        bins stat_mbcount = {8};
        bins stat_aborted = {9};
        bins cmd_refused = {10};
        bins cpb_underflow = {11};
        bins bound_unmet = {12};
      }
    endgroup

    // outcome: the op of a command done, or one of the Refused* codes
    covergroup cg_rc_cmd;
      cp_outcome: coverpoint outcome {
        bins commit = {OpCommit};
        bins init = {OpInit};
        bins abandon = {OpAbandon};
        bins flush_all = {OpFlushAll};
        bins read = {OpRead};
        bins commit_busy = {CommitBusy};
        bins refused_busy = {RefusedBusy};
        bins refused_stream = {RefusedStream};
        bins refused_op_0 = {RefusedOp0};
        bins refused_op_6 = {RefusedOp6};
        bins refused_op_7 = {RefusedOp7};
      }
    endgroup

    function new();
      cg_rc_plan = new;
      cg_rc_err  = new;
      cg_rc_cmd  = new;
    endfunction

    // An IDR picture is counted apart from the other I pictures
    function void sample_plan(int plan_mode, int pic_type, bit idr);
      mode = plan_mode;
      picture = idr && pic_type == 0 ? 3 : pic_type;
      cg_rc_plan.sample();
    endfunction

    function void sample_errors(logic [31:0] bits);
      for (int i = 0; i < 13; i++) begin
        if (!bits[i]) continue;
        error_bit = i;
        cg_rc_err.sample();
      end
    endfunction

    function void sample_command(int value);
      outcome = value;
      cg_rc_cmd.sample();
    endfunction

    function void print();
      $display("COVER plan %0.1f errors %0.1f commands %0.1f", cg_rc_plan.get_coverage(),
               cg_rc_err.get_coverage(), cg_rc_cmd.get_coverage());
    endfunction
  endclass

  // APB4 requester
  class rc_apb;
    virtual akb_rc_tb_if        vif;
    logic                [31:0] rdata;
    bit                         slverr;
    bit                         timed_out;
    bit                         interrupted;
    int                         epoch;
    int                         waited;

    function new(virtual akb_rc_tb_if vif);
      this.vif = vif;
    endfunction

    function void idle();
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
      vif.pwrite <= 1'b0;
      vif.paddr <= '0;
      vif.pwdata <= '0;
      vif.pstrb <= '0;
      vif.pprot <= '0;
    endfunction

    // Setup and access phases. A reset during the access ends it at once;
    // max_wait counts the access-phase cycles with pready low.
    task access (logic [11:0] addr, bit write, logic [31:0] data, int max_wait = 16,
                 logic [3:0] strb = 4'hF);
      int start_epoch = epoch;
      timed_out = 0;
      interrupted = 0;
      waited = 0;
      slverr = 0;
      vif.psel <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite <= write;
      vif.paddr <= addr;
      vif.pwdata <= write ? data : $urandom();
      vif.pstrb <= write ? strb : 4'b0000;
      vif.pprot <= $urandom();
      @(posedge vif.clk);
      vif.penable <= 1'b1;
      forever begin
        @(posedge vif.clk);
        if (epoch != start_epoch) begin
          interrupted = 1;
          return;
        end
        if (vif.pready === 1'b1) break;
        waited++;
        if (waited == max_wait + 1) begin
          timed_out = 1;
          rc_log::fail($sformatf("APB access to %03x took more than %0d cycles", addr, max_wait));
        end
      end
      rdata  = vif.prdata;
      slverr = vif.pslverr;
      idle();
    endtask

    task read(logic [11:0] addr, output logic [31:0] data);
      access (addr, 0, '0);
      data = rdata;
      if (slverr) rc_log::fail($sformatf("read of %03x completed with pslverr", addr));
    endtask

    task write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
      access (addr, 1, data, 16, strb);
      if (slverr) rc_log::fail($sformatf("write of %03x completed with pslverr", addr));
    endtask

    // an access that must complete with pslverr
    task expect_error(logic [11:0] addr, bit write, logic [31:0] data, string what);
      access (addr, write, data);
      if (!interrupted && !slverr)
        rc_log::fail($sformatf("%s of %03x completed without pslverr", what, addr));
    endtask

    // bits that the register table does not define read as zero
    task expect_zero(logic [11:0] addr, logic [31:0] reserved, string what);
      logic [31:0] data;
      read(addr, data);
      if (interrupted) return;
      if ((data & reserved) !== 0)
        rc_log::fail($sformatf(
                     "%s: register %03x reads %08x, bits %08x are not defined and must be zero",
                     what,
                     addr,
                     data,
                     data & reserved
                     ));
    endtask

    task expect_read(logic [11:0] addr, logic [31:0] expected, logic [31:0] mask, string what);
      logic [31:0] data;
      read(addr, data);
      if (interrupted) return;
      if ((data & mask) !== (expected & mask))
        rc_log::fail($sformatf(
                     "%s: register %03x reads %08x, expected %08x (mask %08x)",
                     what,
                     addr,
                     data,
                     expected,
                     mask
                     ));
    endtask
  endclass

  // Observer of every port. Each handshake goes to the model and to the
  // scenario generator in one fixed order per edge: the command that
  // completes, the inputs, then the outputs. Inputs go first because an
  // output may carry a beat taken at the same edge.
  class rc_monitor;
    virtual akb_rc_tb_if vif;
    int num_streams;
    bit measure;

    // configuration shadow and command bookkeeping
    logic [31:0] staging[12];
    bit [383:0] stream_cfg[256];
    logic [15:0] stream_gen[256];
    int model_failures;
    rc_coverage cov;
    int plan_mode[int];
    bit [127:0] request_words[$];
    bit cmd_active;
    int cmd_op;
    longint cmd_start;

    // counts since the last reset
    longint requests, answers, act_beats, mbqp_beats, records, reports;
    longint last_output;
    longint mismatches;

    // port measurements
    rc_figure mbqp_gap;
    rc_figure bu_gap;
    rc_figure slice_gap;
    rc_figure sqp_latency;
    rc_figure stat_stalls;
    rc_figure cmd_time;
    rc_figure slice_gap_unit_first;
    rc_figure slice_gap_unit_later;
    rc_figure slice_gap_two_first;
    rc_figure slice_gap_two_later;
    rc_figure later_decision;
    rc_figure slice_end_gap;
    rc_figure boundary_first_gap;
    rc_figure boundary_later_gap;
    bit every_slice_gap;
    bit boundary_report;
    bit boundary_taken_early = 1;
    longint short_tail_later[3][UnitClasses][2][2];
    string later_decision_worst;
    longint later_decision_counts[longint];
    longint last_mbqp_cycle;
    bit last_mbqp_tlast = 1;
    int pictures_open[256];
    rc_slice_seen slice_queue[$];
    rc_slice_seen current_slice;
    rc_slice_seen previous_slice;
    rc_slice_seen slices_before[$];
    int current_unit_beats;

    // edges of the last handshake of each counted port and of the last
    // completed counter access
    longint request_edge;
    longint record_edge;
    longint report_edge;
    longint counter_edge;
    longint request_cycle[$];
    bit request_idle[$];
    longint last_busy;
    int stall_count;
    bit stat_measure;

    // input cycles with no beat offered between the first offer and the
    // last transfer
    bit req_offered, act_offered;
    longint req_idle, act_idle, req_offer_gaps, act_offer_gaps;

    function new(virtual akb_rc_tb_if vif, int num_streams);
      this.vif = vif;
      this.num_streams = num_streams;
      mbqp_gap = new("mbqp_gap_in_basic_unit_cycles", 0);
      bu_gap = new("basic_unit_decision_cycles", 16);
      slice_gap = new("slice_to_slice_gap_cycles", 0);
      slice_gap_unit_first = new("slice_gap_after_one_mb_unit_first_cycles", 0);
      slice_gap_unit_later = new("slice_gap_after_one_mb_unit_later_cycles", 0);
      slice_gap_two_first = new("slice_gap_after_two_mb_unit_first_cycles", 0);
      slice_gap_two_later = new("slice_gap_after_two_mb_unit_later_cycles", 0);
      later_decision = new("later_slice_decision_cycles", 16);
      slice_end_gap = new("slice_end_gap_cycles", 0);
      boundary_first_gap = new("first_slice_boundary_gap_cycles", 0);
      boundary_later_gap = new("later_slice_boundary_gap_cycles", 0);
      sqp_latency = new("slice_qp_latency_cycles", 128);
      stat_stalls = new("stat_stall_cycles", 0);
      cmd_time = new("command_cycles", CmdLimit);
      cov = new;
      on_reset();
    endfunction

    function void on_reset();
      model_failures = 0;
      cmd_active = 0;
      foreach (staging[i]) staging[i] = '0;
      foreach (stream_gen[i]) stream_gen[i] = '0;
      plan_mode.delete();
      request_words.delete();
      requests = 0;
      answers = 0;
      act_beats = 0;
      mbqp_beats = 0;
      records = 0;
      reports = 0;
      last_mbqp_tlast = 1;
      slice_queue.delete();
      foreach (pictures_open[i]) pictures_open[i] = 0;
      request_cycle.delete();
      request_idle.delete();
      last_busy = vif.cycle;
    endfunction

    function void model_failed(string port, string beat);
      mismatches++;
      model_failures = rc_model_failures();
      rc_log::fail($sformatf("%s beat %s at cycle %0d: %s", port, beat, vif.cycle, rc_model_error()
                   ));
    endfunction

    // a kept check that failed when a later transfer arrived
    function void model_late_failures();
      if (rc_model_failures() == model_failures) return;
      model_failures = rc_model_failures();
      mismatches++;
      rc_log::fail($sformatf("model check failed at cycle %0d: %s", vif.cycle, rc_model_error()));
    endfunction

    // One completed CMD write. The model decides INIT and READ; the other
    // refusals follow from the op and the stream alone.
    function void command(int op, int stream, bit refused);
      bit expect_refused;
      bit [383:0] cfg;
      expect_refused = op < OpCommit || op > OpRead || stream >= num_streams;
      if (expect_refused) rc_model_refuse(stream);
      else
        case (op)
          OpCommit: begin
            foreach (staging[i]) cfg[32*i+:32] = staging[i];
            stream_cfg[stream] = cfg;
            stream_gen[stream]++;
            plan_mode[plan_key(stream, stream_gen[stream])] = cfg[2:1];
            rc_model_commit(stream, cfg);
          end
          OpInit: expect_refused = rc_model_init(stream) == 0;
          OpAbandon, OpFlushAll: ;  // marked at the access start
          default: begin
            expect_refused = rc_model_read(stream) == 0;
            if (!expect_refused) foreach (staging[i]) staging[i] = stream_cfg[stream][32*i+:32];
          end
        endcase
      if (refused != expect_refused)
        rc_log::fail($sformatf(
                     "CMD op %0d stream %0d at cycle %0d: pslverr %0d, the model expects %0d",
                     op,
                     stream,
                     vif.cycle,
                     refused,
                     expect_refused
                     ));
      else sample_command(op, stream, refused);
    endfunction

    // A stream counts as busy from its first slice's request to its report
    function void sample_command(int op, int stream, bit refused);
      if (!refused) begin
        cov.sample_command(op);
        if (op == OpCommit && pictures_open[stream] > 0) cov.sample_command(CommitBusy);
      end else if (op == 0 || op > OpRead) begin
        cov.sample_command(op == 0 ? RefusedOp0 : op == 6 ? RefusedOp6 : RefusedOp7);
      end else if (stream >= num_streams) begin
        cov.sample_command(RefusedStream);
      end else if (op == OpInit && stream_gen[stream] != 0) begin
        cov.sample_command(RefusedBusy);
      end
    endfunction

    function int plan_key(int stream, logic [15:0] gen);
      return stream * 65536 + int'(gen);
    endfunction

    // The block retires abandoned heads and sends their reports while the
    // ABANDON or FLUSH_ALL access is still waiting, so the model takes the
    // marks at the first access-phase edge. The testbench issues these
    // commands only with every request answered and the statistics input
    // idle, which makes the exact marking cycle invisible.
    function void command_start(int op, int stream);
      if (stream >= num_streams) return;
      if (op == OpAbandon) rc_model_abandon(stream);
      if (op == OpFlushAll) rc_model_flush_all();
    endfunction

    // COMMIT, INIT and READ, refused or not, from the first access-phase
    // edge to the edge that samples pready
    function void command_time();
      longint cycles = vif.cycle - cmd_start;
      if (cmd_op != OpCommit && cmd_op != OpInit && cmd_op != OpRead) return;
      cmd_time.add(cycles, vif.cycle);
      if (cycles > CmdLimit)
        rc_log::fail($sformatf(
                     "CMD op %0d took %0d cycles from its access phase at cycle %0d, the limit is %0d",
                     cmd_op,
                     cycles,
                     cmd_start,
                     CmdLimit
                     ));
    endfunction

    function void apb_edge();
      int index;
      logic [31:0] value;
      if (vif.psel === 1'b1 && vif.penable === 1'b1 && vif.pready === 1'b1 && vif.paddr >= RegCounter0
          && vif.paddr < RegCounter0 + 4 * NumCounters)
        counter_edge = vif.cycle;
      if (vif.psel === 1'b1 && vif.penable === 1'b1 && vif.pwrite === 1'b1 && vif.paddr == RegCmd && !cmd_active) begin
        cmd_active = 1;
        cmd_op = vif.pwdata[2:0];
        cmd_start = vif.cycle;
        command_start(vif.pwdata[2:0], vif.pwdata[15:8]);
      end
      if (!(vif.psel === 1'b1 && vif.penable === 1'b1 && vif.pready === 1'b1 && vif.pwrite === 1'b1))
        return;
      if (vif.paddr == RegCmd) begin
        command_time();
        command(vif.pwdata[2:0], vif.pwdata[15:8], vif.pslverr);
        cmd_active = 0;
        return;
      end
      if (vif.pslverr) return;
      if (vif.paddr >= RegCfg0 && vif.paddr < RegCfg0 + 48) begin
        index = (vif.paddr - RegCfg0) / 4;
        for (int b = 0; b < 4; b++) if (vif.pstrb[b]) staging[index][8*b+:8] = vif.pwdata[8*b+:8];
      end else if (vif.paddr >= RegCounter0 && vif.paddr < RegCounter0 + 4 * NumCounters) begin
        index = (vif.paddr - RegCounter0) / 4;
        value = rc_model_counter(index);
        for (int b = 0; b < 4; b++) if (vif.pstrb[b]) value[8*b+:8] = vif.pwdata[8*b+:8];
        rc_model_write_counter(index, value);
      end else if (vif.paddr == RegErr) begin
        rc_model_clear_err(
            vif.pwdata & {{8{vif.pstrb[3]}}, {8{vif.pstrb[2]}}, {8{vif.pstrb[1]}}, {8{vif.pstrb[0]}}});
      end
    endfunction

    function void output_edge();
      bit [127:0] sqp;
      bit [127:0] req;
      bit [63:0] mbqp;
      bit [255:0] rpt;
      int key;
      if (vif.sqp_tvalid === 1'b1 && vif.sqp_tready === 1'b1) begin
        sqp = vif.sqp_tdata;
        answers++;
        last_output = vif.cycle;
        if (rc_model_check_sqp(sqp) != 0) model_failed("sqp", $sformatf("%032x", sqp));
        rc_env_on_sqp(sqp);
        req = request_words.size() != 0 ? request_words.pop_front() : '0;
        key = plan_key(sqp[31:24], sqp[79:64]);
        if (sqp[13] && plan_mode.exists(key)) cov.sample_plan(plan_mode[key], sqp[17:16], req[10]);
        if (sqp[12] && !sqp[13]) pictures_open[sqp[31:24]]--;
        if (request_cycle.size() != 0) begin
          if (request_idle[0]) sqp_latency.add(vif.cycle - request_cycle[0], vif.cycle);
          void'(request_cycle.pop_front());
          void'(request_idle.pop_front());
        end
      end
      if (vif.mbqp_tvalid === 1'b1 && vif.mbqp_tready === 1'b1) begin
        mbqp = vif.mbqp_tdata;
        mbqp_beats++;
        last_output = vif.cycle;
        if (rc_model_check_mbqp(mbqp, int'(vif.mbqp_tlast)) != 0)
          model_failed("mbqp", $sformatf("%016x", mbqp));
        rc_env_on_mbqp(mbqp, vif.mbqp_tlast, vif.cycle);
        mbqp_timing(mbqp[7]);
        last_mbqp_tlast = vif.mbqp_tlast;
        last_mbqp_cycle = vif.cycle;
      end
      if (vif.rpt_tvalid === 1'b1 && vif.rpt_tready === 1'b1) begin
        rpt = vif.rpt_tdata;
        reports++;
        last_output = vif.cycle;
        if (rc_model_check_rpt(rpt) != 0) model_failed("rpt", $sformatf("%064x", rpt));
        rc_env_on_report(rpt);
        report_edge = vif.cycle;
        if (pictures_open[rpt[7:0]] > 0) pictures_open[rpt[7:0]]--;
      end
    endfunction

    // Gaps between QP beats, inside a slice and at each slice start
    function void mbqp_timing(bit bu_start);
      longint gap = vif.cycle - last_mbqp_cycle - 1;
      if (last_mbqp_tlast) begin
        current_slice.last_unit = current_unit_beats;
        previous_slice = current_slice;
        slices_before.push_front(current_slice);
        if (slices_before.size() > SlicesNamed) void'(slices_before.pop_back());
        current_slice = '{default: 0};
        if (slice_queue.size() != 0) current_slice = slice_queue.pop_front();
        current_slice.start = vif.cycle;
        if (mbqp_beats > 1) slice_timing(gap);
      end else if (measure) begin
        if (bu_start) bu_gap.add(gap, vif.cycle);
        else mbqp_gap.add(gap, vif.cycle);
      end
      current_unit_beats = bu_start ? 1 : current_unit_beats + 1;
    endfunction

    function string slice_text(rc_slice_seen slice);
      return $sformatf(
          "stream %0d (%s, units of %0d, %0d %s from %0d)",
          slice.stream,
          ModeNames[slice.mode],
          slice.unit,
          slice.mbs,
          slice.mbs == 1 ? "macroblock" : "macroblocks",
          slice.first_mb
      );
    endfunction

    // A boundary counts as back-to-back only when both slices have 64
    // macroblocks or more, the second was requested well before the first
    // ended, and the second did not wait for the two-picture rule
    function void slice_timing(longint gap);
      bit first = current_slice.first;
      if (every_slice_gap) slice_end_timing(gap);
      if (!measure) return;
      if (!first && current_slice.req_cycle + DecisionLead < previous_slice.start)
        later_decision_gap(gap);
      if (previous_slice.mbs < 64 || current_slice.mbs < 64 || current_slice.req_cycle + 256 >= last_mbqp_cycle)
        return;
      if (current_slice.held) begin
        $display(
            "TB SLICE GAP excluded: slice at cycle %0d (gap %0d), its request at cycle %0d found two pictures of its stream in flight",
            vif.cycle, gap, current_slice.req_cycle);
        return;
      end
      if (gap != 0)
        $display(
            "TB SLICE GAP %0d at cycle %0d: %s slice of %s after %s, whose last unit is %0d %s",
            gap,
            vif.cycle,
            first ? "first" : "later",
            slice_text(
                current_slice
            ),
            slice_text(
                previous_slice
            ),
            previous_slice.last_unit,
            previous_slice.last_unit == 1 ? "macroblock" : "macroblocks"
        );
      slice_gap.add(gap, vif.cycle);
      short_tail_gap(gap, first);
    endfunction

    // The first unit of a later slice starts with a decision, whatever the
    // slice before it was. The text names the slices before it, newest
    // first, back to the last one of its own stream.
    function void later_decision_gap(longint gap);
      string text = $sformatf(
          "at cycle %0d (last beat before at cycle %0d), later slice of %s after",
          vif.cycle,
          last_mbqp_cycle,
          slice_text(
              current_slice
          )
      );
      foreach (slices_before[i]) begin
        text = {text, i == 0 ? " " : ", ", slice_text(slices_before[i])};
        if (slices_before[i].stream == current_slice.stream) break;
      end
      if (later_decision.samples == 0 || gap > later_decision.worst) later_decision_worst = text;
      later_decision.add(gap, vif.cycle);
      if (later_decision_counts.exists(gap)) later_decision_counts[gap]++;
      else later_decision_counts[gap] = 1;
      if (gap > later_decision.limit) $display("TB LATER DECISION %0d idle cycles %s", gap, text);
    endfunction

    function int unit_class(int unit);
      if (unit >= 1 && unit <= 2) return unit - 1;
      if (unit >= 3 && unit <= 7) return 2;
      return unit == 8 ? 3 : unit == 16 ? 4 : unit == 32 ? 5 : 6;
    endfunction

    // Judged boundaries after a last unit of one or two macroblocks, and the
    // later ones among them by mode, unit-size class, last unit and whether
    // the slice before was of the same stream
    function void short_tail_gap(longint gap, bit first);
      int tail = previous_slice.last_unit;
      if (tail == 1) begin
        if (first) slice_gap_unit_first.add(gap, vif.cycle);
        else slice_gap_unit_later.add(gap, vif.cycle);
      end
      if (tail == 2) begin
        if (first) slice_gap_two_first.add(gap, vif.cycle);
        else slice_gap_two_later.add(gap, vif.cycle);
      end
      if (first || tail < 1 || tail > 2) return;
      short_tail_later[current_slice.mode==1?1 : current_slice.mode==2?2 : 0][unit_class(
          previous_slice.unit
      )][tail-1][current_slice.stream!=previous_slice.stream]++;
    endfunction

    // Every slice boundary, whatever the sizes. For the slice_end case the
    // later slice must have been taken before the first QP beat of the one
    // before.
    function void slice_end_timing(longint gap);
      bit first = current_slice.first;
      int tail = previous_slice.last_unit;
      slice_end_gap.add(gap, vif.cycle);
      if (first) boundary_first_gap.add(gap, vif.cycle);
      else boundary_later_gap.add(gap, vif.cycle);
      if (boundary_report)
        $display(
            "TB SLICE BOUNDARY %s slice of stream %0d (%0d macroblocks, taken at cycle %0d) after a last unit of %0d macroblock%s: last beat at cycle %0d, first beat expected at cycle %0d, seen at cycle %0d",
            first ? "first" : "later",
            current_slice.stream,
            current_slice.mbs,
            current_slice.req_cycle,
            tail,
            tail == 1 ? "" : "s",
            last_mbqp_cycle,
            last_mbqp_cycle + 1,
            vif.cycle
        );
      if (gap != 0)
        rc_log::fail($sformatf(
                     "%s slice of stream %0d at cycle %0d: first QP beat expected at cycle %0d, %0d cycles late",
                     first ? "first" : "later",
                     current_slice.stream,
                     vif.cycle,
                     last_mbqp_cycle + 1,
                     gap
                     ));
      if (boundary_taken_early && current_slice.req_cycle >= previous_slice.start)
        rc_log::fail($sformatf(
                     "slice at cycle %0d was taken at cycle %0d, after the slice before began at cycle %0d",
                     vif.cycle,
                     current_slice.req_cycle,
                     previous_slice.start
                     ));
    endfunction

    function void input_edge();
      bit [127:0] req;
      bit [ 31:0] act;
      bit [ 63:0] rec;
      if (vif.req_tvalid === 1'b1 && vif.req_tready === 1'b1) begin
        req = vif.req_tdata;
        requests++;
        request_words.push_back(req);
        rc_model_request(req);
        rc_env_req_taken();
        request_cycle.push_back(vif.cycle);
        request_idle.push_back(requests == answers + 1 && vif.cycle - last_busy > 32);
        slice_queue.push_back('{stream: req[7:0], mode: stream_cfg[req[7:0]][2:1],
                              unit: stream_cfg[req[7:0]][31:16], mbs: req[99:82],
                              first_mb: req[81:64], first: req[11],
                              held: req[11] && pictures_open[req[7:0]] >= 2, req_cycle: vif.cycle,
                              default: 0});
        request_edge = vif.cycle;
        if (req[11]) pictures_open[req[7:0]]++;
      end
      offer_gaps(vif.req_tvalid === 1'b1, vif.req_tready === 1'b1, req_offered, req_idle,
                 req_offer_gaps);
      offer_gaps(vif.act_tvalid === 1'b1, vif.act_tready === 1'b1, act_offered, act_idle,
                 act_offer_gaps);
      if (vif.act_tvalid === 1'b1 && vif.act_tready === 1'b1) begin
        act = vif.act_tdata;
        act_beats++;
        rc_model_activity(act, int'(vif.act_tlast));
      end
      if (vif.stat_tvalid === 1'b1 && vif.stat_tready === 1'b1) begin
        rec = vif.stat_tdata;
        records++;
        record_edge = vif.cycle;
        rc_model_stat(rec);
        if (measure && stat_measure) stat_stalls.add(stall_count, vif.cycle);
        stall_count = 0;
      end else if (vif.stat_tvalid === 1'b1 && vif.rst_n === 1'b1) begin
        stall_count++;
      end
      if (vif.stat_tvalid === 1'b1 || vif.mbqp_tvalid === 1'b1 || vif.rpt_tvalid === 1'b1 || requests != answers)
        last_busy = vif.cycle;
    endfunction

    function void restart_offers();
      req_offered = 0;
      act_offered = 0;
      req_idle = 0;
      act_idle = 0;
    endfunction

    function void offer_gaps(bit valid, bit ready, ref bit offered, ref longint idle,
                             ref longint gaps);
      if (!valid) begin
        if (offered) idle++;
        return;
      end
      offered = 1;
      if (!ready) return;
      gaps += idle;
      idle = 0;
    endfunction

    task run();
      forever begin
        @(posedge vif.clk);
        if (vif.rst_n !== 1'b1 || vif.checks_on !== 1'b1) continue;
        rc_model_edge(vif.cycle);
        apb_edge();
        input_edge();
        output_edge();
        model_late_failures();
      end
    endtask
  endclass

  // Environment and tests
  class rc_env;
    virtual akb_rc_tb_if        vif;
    rc_options                  opt;
    rc_apb                      apb;
    rc_monitor                  mon;
    int                         num_streams;
    int                         slices_in_flight;
    int                         epoch;
    logic                [31:0] irq_enable;

    // driver state
    bit                         act_have;
    bit                         stat_have;
    bit                         stat_pause;
    bit                         stat_stray;
    bit                         stat_inject;
    bit                  [63:0] stat_inject_record;
    bit                         rpt_hold;
    bit                         rpt_pulse;
    bit                         actions_running;
    int                         gap_pct;
    int                         bp_pct;
    int                         busy_commits;
    int                         early_commands;
    int                         early_waiting;
    int                         closing_abandons;
    rc_probe                    request_probes       [$];
    rc_probe                    report_probes        [$];
    int                         probes_run;
    bit                         skip_start_registers;
    bit                         offers_per_group;

    function new(virtual akb_rc_tb_if vif, int num_streams, int slices_in_flight);
      this.vif = vif;
      this.num_streams = num_streams;
      this.slices_in_flight = slices_in_flight;
      opt = new;
      opt.load();
      rc_log::max_errors = opt.max_errors;
      gap_pct = opt.gap_pct;
      bp_pct = opt.bp_pct;
      apb = new(vif);
      mon = new(vif, num_streams);
    endfunction

    function void build();
      if (opt.case_path == "") $fatal(1, "no +CASE given");
      if (rc_env_open(opt.case_path, opt.seed) != 0)
        $fatal(1, "case %s could not be opened", opt.case_path);
      if (rc_env_param(
              "NUM_STREAMS"
          ) != num_streams || rc_env_param(
              "SLICES_IN_FLIGHT"
          ) != slices_in_flight)
        $fatal(
            1,
            "case %s wants NUM_STREAMS=%0d SLICES_IN_FLIGHT=%0d, the block has %0d and %0d",
            opt.case_name,
            rc_env_param(
                "NUM_STREAMS"
            ),
            rc_env_param(
                "SLICES_IN_FLIGHT"
            ),
            num_streams,
            slices_in_flight
        );
      rc_model_reset(num_streams, slices_in_flight);
      irq_enable = $urandom() & ErrMask;
    endfunction

    // ----------------------------------------------------------------------
    // drivers

    task send_request(bit [127:0] beat);
      int start_epoch = epoch;
      while ($urandom_range(
          99
      ) < gap_pct) begin
        @(posedge vif.clk);
        if (epoch != start_epoch) return;
      end
      vif.req_tvalid <= 1'b1;
      vif.req_tdata  <= beat;
      do begin
        @(posedge vif.clk);
        if (epoch != start_epoch) return;
      end while (vif.req_tready !== 1'b1);
      vif.req_tvalid <= 1'b0;
      vif.req_tdata  <= {4{$urandom()}};
    endtask

    task drive_act();
      bit [31:0] act;
      bit last;
      forever begin
        @(posedge vif.clk);
        if (vif.rst_n !== 1'b1) begin
          act_have = 0;
          vif.act_tvalid <= 1'b0;
          continue;
        end
        if (act_have && vif.act_tvalid === 1'b1 && vif.act_tready === 1'b1) act_have = 0;
        if (!act_have && $urandom_range(99) >= gap_pct && rc_env_next_act(act, last) != 0) begin
          act_have = 1;
          vif.act_tdata <= act;
          vif.act_tlast <= last;
        end
        vif.act_tvalid <= act_have;
        if (!act_have) begin
          vif.act_tdata <= $urandom();
          vif.act_tlast <= $urandom();
        end
      end
    endtask

    // A reset test offers a stray record across the reset, so that it is
    // taken in the first cycle that the input can take it.
    task drive_stat();
      bit [63:0] rec;
      int measure;
      forever begin
        @(posedge vif.clk);
        if (vif.rst_n !== 1'b1) begin
          stat_have = stat_stray;
          mon.stat_measure = 0;
          vif.stat_tvalid <= stat_stray;
          vif.stat_tdata  <= {32'h0, 8'h0, 24'h5A5A00};
          continue;
        end
        if (stat_have && vif.stat_tvalid === 1'b1 && vif.stat_tready === 1'b1) begin
          stat_have  = 0;
          stat_stray = 0;
        end
        if (!stat_have && stat_inject) begin
          stat_have = 1;
          stat_inject = 0;
          mon.stat_measure = 0;
          vif.stat_tdata <= stat_inject_record;
        end else if (!stat_have && !stat_pause && $urandom_range(
                99
            ) >= gap_pct && rc_env_next_stat(
                vif.cycle, rec, measure
            ) != 0) begin
          stat_have = 1;
          mon.stat_measure = measure != 0;
          vif.stat_tdata <= rec;
        end
        vif.stat_tvalid <= stat_have;
        if (!stat_have) vif.stat_tdata <= {$urandom(), $urandom()};
      end
    endtask

    task drive_ready();
      forever begin
        @(posedge vif.clk);
        vif.sqp_tready  <= $urandom_range(99) >= bp_pct;
        vif.mbqp_tready <= $urandom_range(99) >= bp_pct;
        vif.rpt_tready  <= rpt_pulse || (!rpt_hold && $urandom_range(99) >= bp_pct);
        rpt_pulse = 0;
      end
    endtask

    // No output beat for stall_cycles while work is left is a hang
    task watchdog();
      forever begin
        @(posedge vif.clk);
        if (vif.cycle > opt.max_cycles) begin
          dump_state("cycle limit");
          $error("WATCHDOG: cycle limit %0d reached", opt.max_cycles);
          $finish;
        end
        if (vif.cycle - mon.last_output > opt.stall_cycles && work_pending()) begin
          dump_state("no progress");
          $error("WATCHDOG: no output beat for %0d cycles", opt.stall_cycles);
          $finish;
        end
        if (rc_log::stop_requested) begin
          dump_state("failures");
          $error("stopped after %0d failures", rc_log::errors);
          $finish;
        end
      end
    endtask

    function bit work_pending();
      return actions_running || rc_env_busy() != 0 || mon.requests != mon.answers;
    endfunction

    function void dump_state(string why);
      $display("TB STATE (%s) at cycle %0d: %s", why, vif.cycle, rc_env_state());
      $display(
          "  block: requests %0d answered %0d, activity %0d, QPs %0d, records %0d, reports %0d",
          mon.requests, mon.answers, mon.act_beats, mon.mbqp_beats, mon.records, mon.reports);
      if (rc_model_finish() != 0) $display("  model: %s", rc_model_error());
      $display("  ports: req %b/%b act %b/%b stat %b/%b sqp %b/%b mbqp %b/%b rpt %b/%b",
               vif.req_tvalid, vif.req_tready, vif.act_tvalid, vif.act_tready, vif.stat_tvalid,
               vif.stat_tready, vif.sqp_tvalid, vif.sqp_tready, vif.mbqp_tvalid, vif.mbqp_tready,
               vif.rpt_tvalid, vif.rpt_tready);
    endfunction

    // ----------------------------------------------------------------------
    // scenario actions

    task command(int op, int stream, bit [127:0] data, bit [383:0] cfg, bit closing = 0);
      int max_wait = 16;
      int start_epoch = epoch;
      int undecided;
      bit early = 0;
      logic [31:0] value;
      if (op == OpCommit)
        for (int i = 0; i < 12; i++) begin
          apb.write(RegCfg0 + 12'(4 * i), cfg[32*i+:32]);
          if (epoch != start_epoch) return;
        end

      // A request that has no slice QP yet may be dispatched before or after
      // the marks, so we wait for every response first, unless the test asks
      // for commands with requests waiting. The statistics input is then
      // held idle while the slices of the stream retire.
      if (op == OpAbandon || op == OpFlushAll) begin
        if (opt.early_cmd_pct != 0 && !closing) early = $urandom_range(99) < opt.early_cmd_pct;
        if (early) begin
          early_commands++;
          if (mon.requests != mon.answers) early_waiting++;
        end
        while (!early && mon.requests != mon.answers) begin
          @(posedge vif.clk);
          if (epoch != start_epoch) return;
        end
        stat_pause = 1;
        while (stat_have) begin
          @(posedge vif.clk);
          if (epoch != start_epoch) return;
        end
        @(posedge vif.clk);

        // An early command has not waited for the responses, so we give the
        // feedback unit time to finish the last record before the marks.
        if (early) repeat (16) @(posedge vif.clk);
        max_wait = op == OpAbandon ? slices_in_flight + 16 : num_streams + slices_in_flight + 16;
      end
      apb.access(RegCmd, 1, {16'h0, 8'(stream), 5'h0, 3'(op)}, max_wait);
      stat_pause = 0;
      if (epoch != start_epoch) return;
      rc_env_cmd_done(op, stream, apb.slverr);

      // A waiting first slice of an abandoned stream that went out after the
      // marks left its picture open, or its slice waiting for records that
      // the generator has dropped. Once every request has its response we
      // abandon the stream again, which closes it in both orders.
      undecided = early ? rc_model_undecided_stream() : -1;
      if (undecided >= 0) begin
        while (mon.requests != mon.answers) begin
          @(posedge vif.clk);
          if (epoch != start_epoch) return;
        end
        closing_abandons++;
        command(OpAbandon, undecided, '0, '0, 1);
      end
      if (data[0] && !apb.slverr)
        rc_log::fail($sformatf(
                     "CMD op %0d stream %0d at cycle %0d was not refused", op, stream, vif.cycle));
      if (op == OpRead && !apb.slverr) begin
        for (int i = 0; i < 12; i++) begin
          apb.read(RegCfg0 + 12'(4 * i), value);
          if (epoch != start_epoch) return;
          if (value !== cfg[32*i+:32])
            rc_log::fail($sformatf(
                         "READ of stream %0d: CFG%0d reads %08x, committed %08x",
                         stream,
                         i,
                         value,
                         cfg[32*i+:32]
                         ));
        end
        apb.read(RegCfgGen, value);
        if (epoch == start_epoch && value[15:0] !== data[47:32])
          rc_log::fail($sformatf(
                       "READ of stream %0d: CFG_GEN reads %04x, expected %04x",
                       stream,
                       value[15:0],
                       data[47:32]
                       ));
      end
    endtask

    task wait_for(int kind, int stream);
      int start_epoch = epoch;
      int quiet = 0;
      while (rc_env_wait_done(
          kind, stream
      ) == 0) begin
        @(posedge vif.clk);
        if (epoch != start_epoch) return;
      end
      if (kind != WaitAll) return;
      while (quiet < 64) begin
        @(posedge vif.clk);
        if (epoch != start_epoch) return;
        if (act_have || stat_have || vif.sqp_tvalid === 1'b1 || vif.mbqp_tvalid === 1'b1 || vif.rpt_tvalid === 1'b1)
          quiet = 0;
        else quiet++;
      end
    endtask

    // COMMIT to a stream whose picture is open. Every request is answered
    // first and the statistics input is held idle until no report has moved
    // for 64 cycles, so that neither a plan nor a completion job can race
    // the command and the model knows which configuration each one reads.
    // Only fields that the scenario generator never reads are changed.
    task busy_commit(int stream);
      int start_epoch = epoch;
      int quiet = 0;
      bit [383:0] cfg = mon.stream_cfg[stream];
      while (mon.requests != mon.answers) begin
        @(posedge vif.clk);
        if (epoch != start_epoch) return;
      end
      stat_pause = 1;
      while (quiet < 64) begin
        @(posedge vif.clk);
        if (epoch != start_epoch) return;
        quiet = stat_have || vif.rpt_tvalid === 1'b1 ? 0 : quiet + 1;
      end

      // bu_step, bu_tol, max_dqp, alpha, smooth, act_weight, gain, aq_limit,
      // vbr_decay and qp_init
      cfg[7:5] = 3'($urandom_range(1, 3));
      cfg[15:8] = 8'($urandom_range(16, 64));
      cfg[5*32+24+:6] = 6'($urandom_range(2, 10));
      cfg[7*32+12+:10] = 10'($urandom_range(240, 272));
      cfg[7*32+22+:9] = 9'($urandom_range(64, 160));
      cfg[8*32+:9] = 9'($urandom_range(0, 256));
      cfg[8*32+9+:9] = 9'($urandom_range(128, 256));
      cfg[8*32+24+:4] = 4'($urandom_range(2, 8));
      cfg[8*32+28+:4] = 4'($urandom_range(3, 6));
      for (int t = 0; t < 3; t++) cfg[(9+t)*32+24+:7] = 7'($urandom_range(26, 34));

      for (int i = 0; i < 12; i++) begin
        apb.write(RegCfg0 + 12'(4 * i), cfg[32*i+:32]);
        if (epoch != start_epoch) return;
      end
      apb.access(RegCmd, 1, {16'h0, 8'(stream), 5'h0, 3'(OpCommit)});
      stat_pause = 0;
      if (epoch != start_epoch) return;
      busy_commits++;
    endtask

    // ----------------------------------------------------------------------
    // counter timing

    function string offset_text(int offset);
      return $sformatf("H%s%0d", offset < 0 ? "-" : "+", offset < 0 ? -offset : offset);
    endfunction

    // Until nothing has moved for 16 cycles, held reports aside
    task wait_quiet();
      int start_epoch = epoch;
      int quiet = 0;
      while (quiet < 16) begin
        @(posedge vif.clk);
        if (epoch != start_epoch) return;
        if (mon.requests != mon.answers || act_have || stat_have || vif.sqp_tvalid === 1'b1
            || vif.mbqp_tvalid === 1'b1 || (vif.rpt_tvalid === 1'b1 && !rpt_hold))
          quiet = 0;
        else quiet++;
      end
    endtask

    // One event in cycle H at the port that a counter counts, and one access
    // to the counter with its access phase in cycle H + offset. Counter 0
    // takes the request beat given, counter 1 a report held at the port and
    // counter 2 a stray record. Both sides start from the edge after the
    // first one below, so that the event's valid (or ready) is driven for
    // the cycle that ends at its third edge.
    task counter_probe(int index, rc_probe probe, bit [127:0] beat = '0);
      logic [11:0] addr = RegCounter0 + 12'(4 * index);
      logic [31:0] start_value, value, written, settled, expected;
      longint event_edge, access_edge;
      string name = $sformatf(
          "%s %s at %s",
          CounterNames[index],
          probe.write ? "write" : "read",
          offset_text(
              probe.offset
          )
      );
      int start_epoch = epoch;
      apb.read(addr, start_value);
      written = probe.write ? $urandom() : start_value;
      @(posedge vif.clk);
      #100ps;
      fork
        begin
          if (index == 0) begin
            repeat (2) @(posedge vif.clk);
            #100ps;
            send_request(beat);
          end else begin
            @(posedge vif.clk);
            #100ps;
            if (index == 1) rpt_pulse = 1;
            else begin
              stat_inject_record = {$urandom(), $urandom()} & 64'h3FFF_FFFF_FFFF_FFFC;
              stat_inject = 1;
            end
          end
        end
        begin
          if (probe.offset >= 0) begin
            repeat (probe.offset + 1) @(posedge vif.clk);
            #100ps;
          end
          apb.access(addr, probe.write, written);
          value = apb.rdata;
        end
      join
      repeat (4) @(posedge vif.clk);
      access_edge = mon.counter_edge;
      event_edge  = index == 0 ? mon.request_edge : index == 1 ? mon.report_edge : mon.record_edge;
      apb.read(addr, settled);
      if (epoch != start_epoch) return;
      probes_run++;

      // The access must have fallen where it was aimed
      if (access_edge - event_edge != probe.offset) begin
        rc_log::fail($sformatf(
                     "%s: the event was taken at edge %0d and the access completed at edge %0d",
                     name,
                     event_edge,
                     access_edge
                     ));
        return;
      end

      // A read shows the event from H+2, and a write at H+1 or later
      // overwrites it
      if (!probe.write) begin
        expected = start_value + 32'(probe.offset >= 2);
        $display("TB PROBE %s: %0d, expected %0d", name, value - start_value,
                 expected - start_value);
        if (value !== expected)
          rc_log::fail($sformatf(
                       "%s of an event in cycle H reads %0d, expected %0d", name, value, expected));
        written = start_value;
      end
      expected = written + 32'(!probe.write || probe.offset <= 0);
      if (probe.write)
        $display(
            "TB PROBE %s: %0d after the write, expected %0d",
            name,
            settled - written,
            expected - written
        );
      if (settled !== expected)
        rc_log::fail($sformatf(
                     "%s of an event in cycle H: the read after reads %0d, expected %0d",
                     name,
                     settled,
                     expected
                     ));
    endtask

    // A request of the scenario as a probe of CNT_REQUESTS on a quiet
    // block, then its picture's report, held at the port, as a probe of
    // CNT_PICTURES
    task probe_request(bit [127:0] beat);
      int start_epoch = epoch;
      int quiet = 0;
      wait_quiet();
      if (epoch != start_epoch) return;
      counter_probe(0, request_probes.pop_front(), beat);
      if (report_probes.size() == 0) return;

      while (quiet < 16) begin
        @(posedge vif.clk);
        if (epoch != start_epoch) return;
        quiet = vif.rpt_tvalid === 1'b1 && !stat_have && vif.mbqp_tvalid !== 1'b1 ? quiet + 1 : 0;
      end
      counter_probe(1, report_probes.pop_front());
      if (report_probes.size() == 0) rpt_hold = 0;
    endtask

    task run_actions();
      bit [127:0] data;
      bit [383:0] cfg;
      int arg0, arg1, kind;
      int start_epoch = epoch;
      bit checked = 0;
      actions_running = 1;
      forever begin
        kind = rc_env_next_action(data, cfg, arg0, arg1);

        // registers once the first commits are in
        if (!checked && !(kind == ActCmd && arg0 == OpCommit)) begin
          checked = 1;
          if (!skip_start_registers) check_registers("start");
          if (epoch != start_epoch) break;
        end

        // a later slice's stream has an open picture
        if (kind == ActReq && opt.busy_commit_pct != 0 && !data[11] && data[7:0] < num_streams
            && mon.stream_gen[data[7:0]] != 0 && $urandom_range(
                99
            ) < opt.busy_commit_pct) begin
          busy_commit(data[7:0]);
          if (epoch != start_epoch) break;
        end

        case (kind)
          ActReq:  if (request_probes.size() != 0) probe_request(data);
 else send_request(data);
          ActCmd:  command(arg0, arg1, data, cfg);
          ActWait: begin
            wait_for(arg0, arg1);
            if (offers_per_group) mon.restart_offers();
          end
          default: break;
        endcase
        if (epoch != start_epoch) break;
      end
      if (epoch == start_epoch) actions_running = 0;
    endtask

    // ----------------------------------------------------------------------
    // setup and checks

    // Reset values, before the first write
    task check_reset_values();
      apb.expect_read(RegCtrl, 32'h0, '1, "CTRL after reset");
      apb.expect_read(RegIrqEn, 32'h0, '1, "IRQ_EN after reset");
    endtask

    // Register read-back with CTRL.ENABLE set and IRQ_EN at irq_enable. Bits
    // that the register table leaves open are masked. A reset on the way ends
    // the check, as it ends the actions.
    task check_registers(string when);
      logic [31:0] params = {9'h0, 7'(slices_in_flight), 7'h0, 9'(num_streams)};
      logic [11:0] unmapped[$] = '{
          12'h028,
          12'h02C,
          12'h030,
          12'h034,
          12'h038,
          12'h03C,
          12'h070,
          12'h074,
          12'h078,
          12'h07C,
          12'h09C
      };
      logic [11:0] registers[$] = '{
          RegId,
          RegVersion,
          RegCtrl,
          RegStatus,
          RegErr,
          RegErrFirst,
          RegIrqEn,
          RegParams,
          RegCmd,
          RegCfgGen,
          RegCfg0 + 12'h14,
          RegCounter0 + 12'h8
      };
      logic [31:0] first;
      int start_epoch = epoch;
      int stream;
      int committed[$];
      repeat (3) unmapped.push_back(12'(4 * $urandom_range(12'h0A0 / 4, 12'hFFC / 4)));

      // read-only values, which ignore writes
      apb.expect_read(RegId, 32'h414B_5243, '1, {when, ": ID"});
      apb.expect_read(RegVersion, 32'h0001_0001, '1, {when, ": VERSION"});
      apb.expect_read(RegParams, params, '1, {when, ": PARAMS"});
      apb.write(RegId, 32'h0);
      apb.write(RegVersion, 32'h0);
      apb.write(RegParams, ~params);
      apb.expect_read(RegId, 32'h414B_5243, '1, {when, ": ID after a write"});
      apb.expect_read(RegVersion, 32'h0001_0001, '1, {when, ": VERSION after a write"});
      apb.expect_read(RegParams, params, '1, {when, ": PARAMS after a write"});
      if (epoch != start_epoch) return;

      // The block is idle with an empty queue at both checks
      apb.expect_read(RegStatus, 32'h3, '1, {when, ": STATUS"});
      apb.write(RegStatus, 32'hFFFF_FFFF);
      apb.expect_read(RegStatus, 32'h3, '1, {when, ": STATUS after a write"});
      apb.read(RegErrFirst, first);
      if (epoch != start_epoch) return;
      if ((first & ~ErrFirstMask) !== 0)
        rc_log::fail($sformatf(
                     "%s: ERR_FIRST reads %08x, bits %08x are not defined and must be zero",
                     when,
                     first,
                     first & ~ErrFirstMask
                     ));
      apb.write(RegErrFirst, ~first);
      apb.expect_read(RegErrFirst, first, '1, {when, ": ERR_FIRST after a write"});
      if (epoch != start_epoch) return;

      // CTRL keeps ENABLE alone
      apb.expect_read(RegCtrl, 32'h1, '1, {when, ": CTRL"});
      apb.write(RegCtrl, 32'hFFFF_FFFF);
      apb.expect_read(RegCtrl, 32'h1, '1, {when, ": CTRL after writing every bit"});
      apb.write(RegCtrl, 32'h0, 4'b0000);
      apb.expect_read(RegCtrl, 32'h1, '1, {when, ": CTRL after a write without strobes"});
      if (epoch != start_epoch) return;

      // IRQ_EN keeps the 13 ERR bits
      apb.expect_read(RegIrqEn, irq_enable, '1, {when, ": IRQ_EN"});
      apb.write(RegIrqEn, 32'h8000_2000 | ErrMask | $urandom());
      apb.expect_read(RegIrqEn, ErrMask, '1, {when, ": IRQ_EN after writing every ERR bit"});
      apb.write(RegIrqEn, irq_enable | ($urandom() & ~ErrMask));
      apb.expect_read(RegIrqEn, irq_enable, '1, {when, ": IRQ_EN after writing undefined bits"});
      apb.write(RegIrqEn, ~irq_enable, 4'b0000);
      apb.expect_read(RegIrqEn, irq_enable, '1, {when, ": IRQ_EN after a write without strobes"});
      if (epoch != start_epoch) return;

      // staging words, all strobes and then random ones, against the shadow
      for (int i = 0; i < 12; i++) begin
        apb.write(RegCfg0 + 12'(4 * i), i < 5 ? $urandom() : 32'hFFFF_FFFF);
        apb.expect_read(RegCfg0 + 12'(4 * i), mon.staging[i], CfgMasks[i], $sformatf(
                        "%s: CFG%0d", when, i));
        apb.expect_zero(RegCfg0 + 12'(4 * i), ~CfgMasks[i], $sformatf(
                        "%s: CFG%0d after writing every bit", when, i));
        if (epoch != start_epoch) return;
      end
      for (int i = 0; i < 12; i++) begin
        apb.write(RegCfg0 + 12'(4 * i), $urandom(), i == 0 ? 4'b0000 : 4'($urandom()));
        apb.expect_read(RegCfg0 + 12'(4 * i), mon.staging[i], CfgMasks[i], $sformatf(
                        "%s: CFG%0d after a strobed write", when, i));
        if (epoch != start_epoch) return;
      end

      // unmapped and unaligned addresses complete with an error and change nothing
      foreach (unmapped[i]) apb.expect_error(unmapped[i], 0, '0, {when, ": read"});
      apb.expect_error(unmapped[$urandom_range(unmapped.size()-1)], 1, $urandom(), {when, ": write"
                       });
      foreach (registers[i])
        apb.expect_error(registers[i] + 12'($urandom_range(1, 3)), 0, '0, {when, ": unaligned read"
                         });
      apb.expect_error(RegCtrl + 12'h2, 1, 32'h0, {when, ": unaligned write"});
      apb.expect_error(RegIrqEn + 12'h1, 1, ~irq_enable, {when, ": unaligned write"});
      apb.expect_error(RegCfg0 + 12'h3, 1, ~mon.staging[0], {when, ": unaligned write"});
      apb.expect_error(RegErr + 12'h2, 1, 32'hFFFF_FFFF, {when, ": unaligned write"});
      apb.expect_error(RegCmd + 12'h1, 1, {16'h0, 8'h0, 5'h0, 3'(OpRead)}, {
                       when, ": unaligned write"});
      apb.expect_read(RegCtrl, 32'h1, '1, {when, ": CTRL after an unaligned write"});
      apb.expect_read(RegIrqEn, irq_enable, '1, {when, ": IRQ_EN after an unaligned write"});
      apb.expect_read(RegCfg0, mon.staging[0], CfgMasks[0], {when, ": CFG0 after an unaligned write"
                      });
      if (epoch != start_epoch) return;

      // READ of a committed stream, written with the undefined bits of CMD set
      foreach (mon.stream_gen[i])
        if (i < num_streams && mon.stream_gen[i] != 0) committed.push_back(i);
      if (committed.size() == 0) return;
      stream = committed[$urandom_range(committed.size()-1)];
      apb.write(RegCmd, {16'hFFFF, 8'(stream), 5'h1F, 3'(OpRead)});
      if (epoch != start_epoch) return;
      apb.expect_read(RegCmd, {15'h0, 1'b0, 8'(stream), 5'h0, 3'(OpRead)}, '1, {
                      when, ": CMD after a READ"});
      apb.expect_read(RegCfgGen, 32'(mon.stream_gen[stream]), 32'h0000_FFFF, $sformatf(
                      "%s: CFG_GEN after a READ of stream %0d", when, stream));
      for (int i = 0; i < 12; i++) begin
        apb.expect_read(RegCfg0 + 12'(4 * i), mon.staging[i], CfgMasks[i], $sformatf(
                        "%s: CFG%0d after a READ of stream %0d", when, i, stream));
        apb.expect_zero(RegCfg0 + 12'(4 * i), ~CfgMasks[i], $sformatf(
                        "%s: CFG%0d after a READ of stream %0d", when, i, stream));
        if (epoch != start_epoch) return;
      end
    endtask

    task setup_block();
      apb.write(RegIrqEn, irq_enable);
      if (rc_env_param("counter_wrap") != 0)
        for (int i = 0; i < NumCounters; i++)
          apb.write(RegCounter0 + 12'(4 * i), 32'hFFFF_FFFF - $urandom_range(40));
      apb.write(RegCtrl, 32'h1);
    endtask

    task check_end();
      logic [31:0] err;
      logic [31:0] first;
      logic [31:0] expected;
      logic [31:0] status;
      logic [31:0] value;

      // nothing left for the block to send
      if (rc_model_finish() != 0)
        rc_log::fail($sformatf("at the end of the test: %s", rc_model_error()));
      if (rc_model_pending() != 0)
        rc_log::fail($sformatf("%0d beats were never compared", rc_model_pending()));
      mon.model_failures = rc_model_failures();
      if (mon.requests != mon.answers)
        rc_log::fail($sformatf("%0d requests, %0d slice QPs", mon.requests, mon.answers));
      if (mon.act_beats != mon.mbqp_beats)
        rc_log::fail($sformatf(
                     "%0d activity beats, %0d macroblock QPs", mon.act_beats, mon.mbqp_beats));

      apb.read(RegErr, err);
      expected = rc_model_err_bits() & ErrMask;
      if ((err & ErrMask) !== expected)
        rc_log::fail($sformatf("ERR reads %04x, expected %04x", err, expected));
      mon.cov.sample_errors(err & expected);
      check_expected_errors(err);
      check_act_count_slices();
      apb.read(RegErrFirst, first);
      if (first[31] !== (err != 0) || (first[31] && (first[3:0] == 0 || first[3:0] > 13 || !err[first[3:0]-1])))
        rc_log::fail($sformatf("ERR_FIRST reads %08x with ERR %04x", first, err));
      else if (rc_model_check_err_first(first) == 0)
        rc_log::fail($sformatf(
                     "ERR_FIRST reads %08x (%s, stream %0d), which the model does not expect as the first error",
                     first,
                     first[31] ? ErrNames[first[3:0]-1] : "none",
                     first[15:8]
                     ));
      if (vif.irq !== ((err & irq_enable) != 0))
        rc_log::fail($sformatf("irq_o is %b with ERR %04x and IRQ_EN %04x", vif.irq, err, irq_enable
                     ));
      for (int i = 0; i < NumCounters; i++) begin
        apb.read(RegCounter0 + 12'(4 * i), value);
        check_counter(i, value);
      end
      apb.read(RegStatus, status);
      if (status[1:0] !== 2'b11 || status[15:8] !== 0)
        rc_log::fail($sformatf("STATUS reads %08x after the test, expected idle and empty", status
                     ));
    endtask

    // Slices whose activity ended early or late and whose QP beats all came
    // out. The case can ask for every kind, with and without request error.
    function void check_act_count_slices();
      string kinds[2] = '{"slice without error", "error slice"};
      string ends[2] = '{"early", "late"};
      int counts[2][2];
      int total = 0;
      foreach (counts[error, late]) begin
        counts[error][late] = rc_env_act_count_slices(error, late);
        total += counts[error][late];
      end
      if (total != 0 || rc_env_param("expect.act_count_slices") != 0)
        $display(
            "TB ACT_COUNT slices: early %0d, late %0d, error slices early %0d, late %0d",
            counts[0][0],
            counts[0][1],
            counts[1][0],
            counts[1][1]
        );
      if (rc_env_param("expect.act_count_slices") == 0) return;
      foreach (counts[error, late])
      if (counts[error][late] == 0)
        rc_log::fail(
            $sformatf(
            "no %s whose activity ends %s had its QP beats compared", kinds[error], ends[late]));
    endfunction

    function void check_counter(int index, logic [31:0] value);
      if (value !== rc_model_counter(index))
        rc_log::fail($sformatf(
                     "%s reads %0d, the model counts %0d",
                     CounterNames[index],
                     value,
                     rc_model_counter(
                         index
                     )
                     ));
    endfunction

    function void check_expected_errors(logic [31:0] err);
      foreach (ErrNames[i])
      if (rc_env_param({"expect.", ErrNames[i]}) != 0 && !err[i])
        rc_log::fail($sformatf("the case expects ERR %s, the block never set it", ErrNames[i]));
    endfunction

    function void print_targets();
      string line;
      for (int i = 0;; i++) begin
        line = rc_env_target(i);
        if (line == "") break;
        $display("%s", line);
        if (line.substr(line.len() - 4, line.len() - 1) != "fail") continue;
        if (rate_figure(line)) rc_log::rate_miss(line);
        else rc_log::fail(line);
      end
    endfunction

    // The CPB mismatch and exact-QP figures check the block's values, the
    // others judge the rate control itself
    function bit rate_figure(string line);
      string names[6] = '{
          "cbr_rate_pct",
          "cbr_window_pct",
          "cbr_underflows",
          "cbr_overflows",
          "vbr_rate_pct",
          "vbr_underflows"
      };
      foreach (names[i])
      if (line.len() > names[i].len() + 7 && line.substr(7, 7 + names[i].len()) == {names[i], "."})
        return 1;
      return 0;
    endfunction

    // A test that asks for a command scenario must have made it
    function void check_scenarios();
      int unsigned marked, unmarked, either;
      rc_model_orders(marked, unmarked, either);
      if (busy_commits != 0 || early_commands != 0)
        $display(
            "TB COMMANDS busy commits %0d, early ABANDON or FLUSH_ALL %0d, with requests waiting %0d%s",
            busy_commits,
            early_commands,
            early_waiting,
            $sformatf(
                ", dispatched before the marks %0d, after %0d, either %0d, closing ABANDON %0d",
                marked,
                unmarked,
                either,
                closing_abandons
            )
        );
      if (opt.busy_commit_pct != 0 && busy_commits == 0)
        rc_log::fail("no COMMIT was sent to a busy stream");
      if (opt.early_cmd_pct != 0 && early_waiting == 0)
        rc_log::fail("no ABANDON or FLUSH_ALL was sent while a request waited for its response");
    endfunction

    // Port targets. The case names the figures that must have samples.
    function void check_port_targets();
      rc_figure figures[10] = '{
          mon.mbqp_gap,
          mon.bu_gap,
          mon.slice_gap,
          mon.sqp_latency,
          mon.stat_stalls,
          mon.slice_gap_unit_first,
          mon.slice_gap_unit_later,
          mon.slice_gap_two_first,
          mon.slice_gap_two_later,
          mon.later_decision
      };
      string keys[10] = '{
          "target.mbqp",
          "target.bu",
          "target.slice",
          "target.sqp",
          "target.stat",
          "target.slice_unit_first",
          "target.slice_unit_later",
          "target.slice_two_first",
          "target.slice_two_later",
          "target.later_decision"
      };
      string line;
      if (mon.slice_gap_unit_first.samples != 0 || mon.slice_gap_unit_later.samples != 0)
        $display(
            "TB SLICE GAP after a one-macroblock unit: %0d first slices, %0d later slices measured",
            mon.slice_gap_unit_first.samples,
            mon.slice_gap_unit_later.samples
        );
      if (mon.slice_gap_two_first.samples != 0 || mon.slice_gap_two_later.samples != 0)
        $display(
            "TB SLICE GAP after a two-macroblock unit: %0d first slices, %0d later slices measured",
            mon.slice_gap_two_first.samples,
            mon.slice_gap_two_later.samples
        );
      if (mon.later_decision.samples != 0) begin
        line = "TB LATER DECISION idle cycles:";
        foreach (mon.later_decision_counts[gap])
        line = {line, $sformatf(" %0d x%0d", gap, mon.later_decision_counts[gap])};
        $display("%s", line);
        $display("TB LATER DECISION %0d later slices judged, worst %0d idle cycles %s",
                 mon.later_decision.samples, mon.later_decision.worst, mon.later_decision_worst);
      end
      foreach (figures[i]) begin
        figures[i].print();
        if (figures[i].samples != 0 && figures[i].worst > figures[i].limit)
          rc_log::fail($sformatf(
                       "%s: %0d against a limit of %0d, worst at cycle %0d",
                       figures[i].name,
                       figures[i].worst,
                       figures[i].limit,
                       figures[i].worst_cycle
                       ));
        if (figures[i].samples == 0 && rc_env_param(keys[i]) != 0)
          rc_log::fail($sformatf("%s: no sample was taken", figures[i].name));
      end
      check_short_tail_classes();
    endfunction

    // Classes that target.slice_short_tails asks for. A unit of one
    // macroblock cannot end in two, and CQP is asked for in units of 1, 2,
    // 8, 16 and 32 only.
    function bit short_tail_required(int mode, int unit, int tail);
      if (UnitClassNames[unit] == "other" || (UnitClassNames[unit] == "1" && tail == 1)) return 0;
      return mode != 0 || UnitClassNames[unit] != "3..7";
    endfunction

    // Judged later slices after last units of one and two macroblocks, by
    // the later slice's mode and the unit-size class of the slice before.
    // Each class asked for must have a sample after a slice of its own
    // stream and after one of another.
    function void check_short_tail_classes();
      string line;
      longint total = 0;
      bit required = rc_env_param("target.slice_short_tails") != 0;
      foreach (mon.short_tail_later[m, u, t, o]) total += mon.short_tail_later[m][u][t][o];
      if (total == 0 && !required) return;
      for (int m = 0; m < 3; m++) begin
        line = $sformatf("TB SLICE GAP later slices in %s after", ModeNames[m]);
        for (int u = 0; u < UnitClasses; u++)
        for (int t = 0; t < 2; t++) begin
          if (short_tail_required(
                  m, u, t
              ) || mon.short_tail_later[m][u][t][0] + mon.short_tail_later[m][u][t][1] != 0)
            line = {
              line,
              $sformatf(
                  " %s/%0d %0d+%0d",
                  UnitClassNames[u],
                  t + 1,
                  mon.short_tail_later[m][u][t][0],
                  mon.short_tail_later[m][u][t][1]
              )
            };
          if (required && short_tail_required(m, u, t))
            for (int o = 0; o < 2; o++)
            if (mon.short_tail_later[m][u][t][o] == 0)
              rc_log::fail($sformatf(
                           "no judged later slice in %s after a last unit of %0d in units of %s, the slice before of %s stream",
                           ModeNames[m],
                           t + 1,
                           UnitClassNames[u],
                           o ? "another" : "the same"
                           ));
        end
        $display("%s", line);
      end
    endfunction

    // ----------------------------------------------------------------------
    // reset

    task assert_reset(int cycles);
      #($urandom_range(1500) * 1ps);
      vif.rst_n = 1'b0;
      epoch++;
      apb.epoch = epoch;
      apb.idle();
      vif.req_tvalid <= 1'b0;
      stat_pause = 0;
      stat_stray = 1;
      mon.on_reset();
      rc_model_reset(num_streams, slices_in_flight);
      rc_env_reset();
      repeat (cycles) @(posedge vif.clk);
      #300ps;
    endtask

    // The enable is written while the block is still in reset, so the access
    // completes in the first cycle after it ends.
    task release_and_enable();
      fork
        begin
          @(posedge vif.clk);
          apb.write(RegCtrl, 32'h1);
          apb.write(RegIrqEn, irq_enable);
        end
        begin
          repeat ($urandom_range(1, 3)) @(posedge vif.clk);
          #($urandom_range(200, 1800) * 1ps);
          vif.rst_n = 1'b1;
        end
      join
    endtask

    // ----------------------------------------------------------------------
    // tests

    task test_mix();
      check_reset_values();
      setup_block();
      run_actions();
    endtask

    task test_reset_mid();
      check_reset_values();
      setup_block();
      // A reset ends the running actions without clearing actions_running,
      // so the next pass starts a new run rather than waiting for the old one.
      for (int r = 0; r <= opt.resets; r++) begin
        int cycles = $urandom_range(500, 6000);
        actions_running = 1;
        fork
          run_actions();
        join_none
        if (r == opt.resets) break;
        while (cycles-- > 0 && actions_running) @(posedge vif.clk);
        if (!actions_running) break;
        assert_reset($urandom_range(2, 12));
        release_and_enable();
      end
      @(posedge vif.clk);
      while (actions_running) @(posedge vif.clk);
    endtask

    task test_first_cycle();
      // an access held from inside the reset
      assert_reset(4);
      release_and_enable();
      run_actions();
    endtask

    task test_targets();
      mon.measure = 1;
      gap_pct = 0;
      bp_pct = 0;
      check_reset_values();
      setup_block();
      run_actions();
    endtask

    // Every slice boundary fails at once when it has a gap. The requests and
    // activity must have been offered without a break, and the registers
    // are left alone until the end so that nothing else reaches the block.
    task test_later_slice_gap();
      mon.every_slice_gap = 1;
      mon.boundary_report = 1;
      mon.boundary_taken_early = 0;
      skip_start_registers = 1;
      test_targets();
      mon.slice_end_gap.print();
      mon.boundary_first_gap.print();
      mon.boundary_later_gap.print();
      $display("TB OFFER request gaps %0d, activity gaps %0d", mon.req_offer_gaps,
               mon.act_offer_gaps);
      if (mon.boundary_later_gap.samples == 0)
        rc_log::fail("no later slice followed another slice");
      if (mon.req_offer_gaps != 0 || mon.act_offer_gaps != 0)
        rc_log::fail("requests or activity were not offered without a break");
    endtask

    // Groups of requests in a fixed order, each group on an idle block. The
    // requests and activity of each group must be offered without a break,
    // and the decision of every group's later slice must have been judged.
    task test_head_decision();
      int groups = rc_env_param("groups");
      offers_per_group = 1;
      test_targets();
      $display("TB OFFER request gaps %0d, activity gaps %0d", mon.req_offer_gaps,
               mon.act_offer_gaps);
      $display("TB GROUPS %0d, later slices judged %0d", groups, mon.later_decision.samples);
      if (groups == 0) rc_log::fail("the case sends no groups of requests");
      else if (mon.later_decision.samples != groups)
        rc_log::fail(
            $sformatf(
            "%0d later slice decisions judged in %0d groups", mon.later_decision.samples, groups));
      if (mon.req_offer_gaps != 0 || mon.act_offer_gaps != 0)
        rc_log::fail("requests or activity of a group were not offered without a break");
    endtask

    // Every slice boundary fails at once when it has a gap
    task test_slice_end();
      mon.every_slice_gap = 1;
      test_targets();
      mon.slice_end_gap.print();
      if (mon.slice_end_gap.samples == 0) rc_log::fail("no slice followed another");
    endtask

    // Stray records on the idle block, then the requests and reports of the
    // scenario, each against its counter
    task test_counter_timing();
      rc_probe record_probes[$];
      int probes;
      gap_pct = 0;
      bp_pct  = 0;
      check_reset_values();
      setup_block();

      for (int offset = 0; offset <= 6; offset++) begin
        record_probes.push_back('{offset, 0});
        request_probes.push_back('{offset, 0});
        report_probes.push_back('{offset, 0});
      end
      for (int offset = -1; offset <= 2; offset++) begin
        record_probes.push_back('{offset, 1});
        request_probes.push_back('{offset, 1});
      end
      probes = record_probes.size() + request_probes.size() + report_probes.size();

      stat_pause = 1;
      foreach (record_probes[i]) counter_probe(2, record_probes[i]);
      stat_pause = 0;
      rpt_hold   = 1;
      run_actions();
      rpt_hold = 0;
      $display("TB COUNTER PROBES %0d of %0d", probes_run, probes);
      if (probes_run != probes)
        rc_log::fail($sformatf("%0d of %0d counter probes ran", probes_run, probes));
    endtask

    task run();
      build();
      apb.idle();
      vif.req_tvalid  <= 1'b0;
      vif.act_tvalid  <= 1'b0;
      vif.stat_tvalid <= 1'b0;
      vif.sqp_tready  <= 1'b0;
      vif.mbqp_tready <= 1'b0;
      vif.rpt_tready  <= 1'b0;
      fork
        drive_act();
        drive_stat();
        drive_ready();
        mon.run();
        watchdog();
      join_none

      // the power-on reset comes from the top
      wait (vif.checks_on === 1'b1);
      repeat (5) @(posedge vif.clk);
      #300ps;
      vif.rst_n = 1'b1;
      repeat (4) @(posedge vif.clk);
      case (opt.test)
        "mix": test_mix();
        "reset_mid": test_reset_mid();
        "first_cycle": test_first_cycle();
        "targets": test_targets();
        "slice_end": test_slice_end();
        "later_slice_gap": test_later_slice_gap();
        "head_decision": test_head_decision();
        "counter_timing": test_counter_timing();
        default: $fatal(1, "unknown test %s", opt.test);
      endcase
      check_end();
      check_registers("end");
      check_scenarios();
      mon.cmd_time.print();
      print_targets();
      if (mon.measure) check_port_targets();
      mon.cov.print();
      $display(
          "TB SUMMARY test=%s case=%s seed=%0d requests=%0d qps=%0d records=%0d reports=%0d errors=%0d rate_misses=%0d",
          opt.test, opt.case_name, opt.seed, mon.requests, mon.mbqp_beats, mon.records,
          mon.reports, rc_log::errors, rc_log::rate_misses);
      if (rc_log::errors != 0) $fatal(1, "FAILED %s", opt.test);

      // No coverage file is written after $fatal under Verilator, so a
      // coverage run whose only failures are missed rate figures ends with
      // $finish and a TB END line that names the misses. The simulator's run
      // of the test still fails.
      if (rc_log::rate_misses == 0) begin
        $display("TB END test=%s: no testbench check failed", opt.test);
      end else begin
`ifdef VERILATOR
        $display("TB END test=%s: %0d rate figures missed, no other check failed", opt.test,
                 rc_log::rate_misses);
`else
        $fatal(1, "FAILED %s: %0d rate figures missed", opt.test, rc_log::rate_misses);
`endif
      end
      $finish;
    endtask
  endclass

endpackage
