// System testbench classes: akb_rc driving akb_ec
package akb_sys_tb_pkg;
  timeunit 1ns; timeprecision 1ps;

  import akb_rc_tb_pkg::rc_apb;
  import akb_rc_tb_pkg::rc_log;
  import akb_rc_tb_pkg::rc_monitor;
  import akb_tb_pkg::akb_env;
  import akb_tb_pkg::akb_apb;
  import akb_tb_pkg::akb_report;

  // scenario
  import "DPI-C" function int sys_env_open(
    input string case_path,
    input int unsigned seed,
    input string out_dir
  );
  import "DPI-C" function int sys_env_param(
    input string name,
    input int dflt
  );
  import "DPI-C" function int sys_env_stream(
    input int index,
    output bit [383:0] cfg
  );
  import "DPI-C" function int sys_env_next_req(
    input longint cycle,
    output bit [127:0] req
  );
  import "DPI-C" function void sys_env_req_taken(input longint cycle);
  import "DPI-C" function int sys_env_next_act(
    output bit [31:0] act,
    output bit last
  );
  import "DPI-C" function void sys_env_on_sqp(
    input bit [127:0] sqp,
    input longint cycle
  );
  import "DPI-C" function int sys_env_mbqp_room(input longint cycle);
  import "DPI-C" function void sys_env_on_mbqp(
    input bit [63:0] mbqp,
    input bit last,
    input longint cycle
  );
  import "DPI-C" function void sys_env_on_report(
    input bit [255:0] rpt,
    input longint cycle
  );
  import "DPI-C" function int sys_env_next_beat(
    input longint cycle,
    output bit [255:0] beat,
    output bit last
  );
  import "DPI-C" function void sys_env_on_nal_beat(
    input bit [63:0] data,
    input int keep,
    input int user,
    input int last,
    input longint cycle
  );
  import "DPI-C" function int sys_env_busy();
  import "DPI-C" function string sys_env_state();
  import "DPI-C" function int sys_env_finish();
  import "DPI-C" function string sys_env_message(input int index);
  import "DPI-C" function string sys_env_target(input int index);
  import "DPI-C" function int sys_env_failures();
  import "DPI-C" function string sys_env_error();

  // Both blocks run at their default parameters, which the set-up compares
  // with the PARAMS and BUILD registers
  localparam int RcNumStreams = 256;
  localparam int RcSlicesInFlight = 32;
  localparam int EcMaxWidthMbs = 512;
  localparam bit EcCabac = 1'b1;
  localparam bit EcTransform8x8 = 1'b1;
  localparam bit EcHigh422 = 1'b1;

  localparam logic [31:0] RcId = 32'h414B_5243;
  localparam logic [31:0] RcParamsMask = 32'h007F_01FF;
  localparam logic [31:0] EcBuildMask = 32'hFFFF_0007;

  // Run options: plusargs, then the case, then these defaults
  class sys_options;
    string              case_path    = "";
    string              case_name    = "";
    int unsigned        seed         = 1;
    string              out_dir      = "";
    string              test         = "sys";
    int                 bp_pct       = -1;
    int                 stall_cycles = -1;
    int                 max_errors   = 3;
    logic        [31:0] rc_err       = '0;
    logic        [31:0] rc_err_clear = '0;
    logic        [31:0] ec_err       = '0;

    function logic [31:0] hex_arg(string name);
      string text;
      if (!$value$plusargs({name, "=%s"}, text)) return '0;
      if (text.len() > 2 && (text.substr(0, 1) == "0x" || text.substr(0, 1) == "0X"))
        text = text.substr(2, text.len() - 1);
      return text.atohex();
    endfunction

    function void load();
      void'($value$plusargs("CASE=%s", case_path));
      void'($value$plusargs("SEED=%d", seed));
      void'($value$plusargs("OUT_DIR=%s", out_dir));
      void'($value$plusargs("TEST=%s", test));
      void'($value$plusargs("BP_PCT=%d", bp_pct));
      void'($value$plusargs("STALL_CYCLES=%d", stall_cycles));
      void'($value$plusargs("MAX_ERRORS=%d", max_errors));
      rc_err = hex_arg("RC_ERR");
      rc_err_clear = hex_arg("RC_ERR_CLEAR");
      ec_err = hex_arg("EC_ERR");
      case_name = case_path;
      for (int i = case_path.len() - 1; i >= 0; i--) begin
        if (case_path[i] == "/") begin
          case_name = case_path.substr(i + 1, case_path.len() - 1);
          break;
        end
      end
    endfunction

    // The scenario makes the input gaps and the quantizer pipeline's
    // backpressure, so only the other outputs' backpressure is ours.
    function void from_case();
      if (bp_pct < 0) bp_pct = sys_env_param("backpressure_pct", 10);
      if (stall_cycles < 0) stall_cycles = sys_env_param("timeout_cycles", 50_000);
    endfunction
  endclass

  // Both blocks, their models and the scenario
  class sys_bench;
    virtual akb_rc_tb_if rc_vif;
    virtual akb_tb_if ec_vif;
    sys_options opt;

    // engine side: APB requester, and the engine testbench's monitor for
    // the register writes and commands
    rc_apb rc_bus;
    rc_monitor rc_mon;
    logic [31:0] rc_irq_enable;
    int model_failures;

    // encoder side: board, packet and record sinks, APB requester and end
    // checks of the encoder testbench
    akb_env ec;

    // driver state
    bit traffic_on;
    bit req_have;
    bit act_have;
    bit beat_have;
    bit [127:0] req_beat;
    bit [31:0] act_beat;
    bit act_last;
    bit [255:0] rec_beat;
    bit rec_last;

    // counts
    int streams;
    longint requests, answers, act_beats, mbqp_beats, records, reports, in_beats, out_beats;
    longint last_move;
    longint start_cycle;

    function new(virtual akb_rc_tb_if rc_vif, virtual akb_tb_if ec_vif);
      this.rc_vif = rc_vif;
      this.ec_vif = ec_vif;
      opt = new;
      opt.load();
    endfunction

    function void fail(string text);
      akb_report::fail(text);
    endfunction

    function int errors();
      return akb_report::errors + rc_log::errors;
    endfunction

    function void build();
      if (opt.case_path == "") $fatal(1, "no +CASE given");
      if (opt.out_dir == "") $fatal(1, "no +OUT_DIR given");
      if (sys_env_open(opt.case_path, opt.seed, opt.out_dir) != 0)
        $fatal(1, "case %s could not be opened", opt.case_path);
      opt.from_case();

      // The scenario writes the stream files, so the encoder's sink writes none
      ec = new(ec_vif, EcMaxWidthMbs, EcCabac, EcTransform8x8, EcHigh422);
      ec.cfg.out_dir = "";
      ec.cfg.stat_en = 1;
      ec.cfg.bp_pct = opt.bp_pct;
      ec.board.model = akb_tb_pkg::akb_model_dpi_new(EcMaxWidthMbs, int'(EcCabac),
                                                     int'(EcTransform8x8), int'(EcHigh422));
      ec.sink = new(ec_vif, ec.board, ec.cfg);
      ec.stat_sink = new(ec_vif, ec.board, 0);
      ec.apb = new(ec_vif);
      akb_report::max_errors = opt.max_errors;
      rc_log::max_errors = opt.max_errors;

      rc_bus = new(rc_vif);
      rc_mon = new(rc_vif, RcNumStreams);
      akb_rc_tb_pkg::rc_model_reset(RcNumStreams, RcSlicesInFlight);
    endfunction

    // ----------------------------------------------------------------------
    // monitor

    function void model_failed(string port, string beat);
      model_failures = akb_rc_tb_pkg::rc_model_failures();
      fail($sformatf(
           "%s beat %s at cycle %0d: %s", port, beat, rc_vif.cycle, akb_rc_tb_pkg::rc_model_error()
           ));
    endfunction

    // a kept check that failed when a later transfer arrived
    function void model_late_failures();
      if (akb_rc_tb_pkg::rc_model_failures() == model_failures) return;
      model_failures = akb_rc_tb_pkg::rc_model_failures();
      fail($sformatf(
           "engine model check failed at cycle %0d: %s",
           rc_vif.cycle,
           akb_rc_tb_pkg::rc_model_error()
           ));
    endfunction

    // The statistics records are the encoder's, so each one goes to both
    // models: the engine's takes it as an input, the encoder's checks it.
    function void engine_inputs(longint cycle);
      bit [127:0] req;
      bit [ 31:0] act;
      bit [ 63:0] rec;
      if (rc_vif.req_tvalid === 1'b1 && rc_vif.req_tready === 1'b1) begin
        req = rc_vif.req_tdata;
        requests++;
        last_move = cycle;
        req_have  = 0;
        akb_rc_tb_pkg::rc_model_request(req);
        sys_env_req_taken(cycle);
      end
      if (rc_vif.act_tvalid === 1'b1 && rc_vif.act_tready === 1'b1) begin
        act = rc_vif.act_tdata;
        act_beats++;
        last_move = cycle;
        act_have  = 0;
        akb_rc_tb_pkg::rc_model_activity(act, int'(rc_vif.act_tlast));
      end
      if (rc_vif.stat_tvalid === 1'b1 && rc_vif.stat_tready === 1'b1) begin
        rec = rc_vif.stat_tdata;
        records++;
        last_move = cycle;
        akb_rc_tb_pkg::rc_model_stat(rec);
        ec.board.last_progress = cycle;
        ec.stat_sink.received.push_back(rec);
      end
      while (ec.stat_sink.received.size() != 0 && akb_tb_pkg::akb_model_dpi_stat_ready(
          ec.board.model
      ) != 0)
      ec.stat_sink.check(ec.stat_sink.received.pop_front());
    endfunction

    function void engine_outputs(longint cycle);
      bit [127:0] sqp;
      bit [ 63:0] mbqp;
      bit [255:0] rpt;
      if (rc_vif.sqp_tvalid === 1'b1 && rc_vif.sqp_tready === 1'b1) begin
        sqp = rc_vif.sqp_tdata;
        answers++;
        last_move = cycle;
        if (akb_rc_tb_pkg::rc_model_check_sqp(sqp) != 0)
          model_failed("sqp", $sformatf("%032x", sqp));
        sys_env_on_sqp(sqp, cycle);
      end
      if (rc_vif.mbqp_tvalid === 1'b1 && rc_vif.mbqp_tready === 1'b1) begin
        mbqp = rc_vif.mbqp_tdata;
        mbqp_beats++;
        last_move = cycle;
        if (akb_rc_tb_pkg::rc_model_check_mbqp(mbqp, int'(rc_vif.mbqp_tlast)) != 0)
          model_failed("mbqp", $sformatf("%016x", mbqp));
        sys_env_on_mbqp(mbqp, rc_vif.mbqp_tlast, cycle);
      end
      if (rc_vif.rpt_tvalid === 1'b1 && rc_vif.rpt_tready === 1'b1) begin
        rpt = rc_vif.rpt_tdata;
        reports++;
        last_move = cycle;
        if (akb_rc_tb_pkg::rc_model_check_rpt(rpt) != 0)
          model_failed("rpt", $sformatf("%064x", rpt));
        sys_env_on_report(rpt, cycle);
      end
    endfunction

    function void encoder_ports(longint cycle);
      if (ec_vif.released >= 2 && ec_vif.s_tvalid === 1'b1 && ec_vif.s_tready === 1'b1) begin
        in_beats++;
        last_move = cycle;
        beat_have = 0;
        ec.board.push_beat(ec_vif.s_tdata, ec_vif.s_tlast, cycle);
      end
      if (ec_vif.released >= 2 && ec_vif.m_tvalid === 1'b1 && ec_vif.m_tready === 1'b1) begin
        out_beats++;
        last_move = cycle;
        ec.sink.take_beat();
        sys_env_on_nal_beat(ec_vif.m_tdata, int'(ec_vif.m_tkeep), int'(ec_vif.m_tuser),
                            int'(ec_vif.m_tlast), cycle);
      end
      ec.sink.match();
    endfunction

    // Next beats and readies. A beat that is offered is held until it moves.
    function void drive(longint cycle);
      bit [127:0] req;
      bit [31:0] act;
      bit last;
      bit [255:0] beat;

      if (traffic_on && !req_have && sys_env_next_req(cycle, req) != 0) begin
        req_have = 1;
        req_beat = req;
      end
      rc_vif.req_tvalid <= req_have;
      rc_vif.req_tdata  <= req_have ? req_beat : {4{$urandom()}};

      if (traffic_on && !act_have && sys_env_next_act(act, last) != 0) begin
        act_have = 1;
        act_beat = act;
        act_last = last;
      end
      rc_vif.act_tvalid <= act_have;
      rc_vif.act_tdata  <= act_have ? act_beat : $urandom();
      rc_vif.act_tlast  <= act_have ? act_last : 1'b0;

      if (traffic_on && !beat_have && sys_env_next_beat(cycle, beat, last) != 0) begin
        beat_have = 1;
        rec_beat  = beat;
        rec_last  = last;
      end
      ec_vif.s_tvalid <= beat_have;
      ec_vif.s_tdata <= beat_have ? rec_beat : {8{$urandom()}};
      ec_vif.s_tlast <= beat_have ? rec_last : 1'b0;

      rc_vif.sqp_tready <= $urandom_range(99) >= opt.bp_pct;
      rc_vif.rpt_tready <= $urandom_range(99) >= opt.bp_pct;
      rc_vif.mbqp_tready <= traffic_on && sys_env_mbqp_room(cycle) != 0;
      ec_vif.m_tready <= $urandom_range(99) >= opt.bp_pct;
    endfunction

    // One process for every port, so that the models and the scenario see
    // each edge in a fixed order: the command that completes, the engine's
    // inputs, its outputs, then the encoder's ports.
    task run_ports();
      longint cycle;
      forever begin
        @(posedge rc_vif.clk);
        if (rc_vif.rst_n !== 1'b1 || rc_vif.checks_on !== 1'b1) continue;
        cycle = rc_vif.cycle;
        akb_rc_tb_pkg::rc_model_edge(cycle);
        rc_mon.apb_edge();
        engine_inputs(cycle);
        engine_outputs(cycle);
        model_late_failures();
        encoder_ports(cycle);
        drive(cycle);
        watch(cycle);
      end
    endtask

    // ----------------------------------------------------------------------
    // watchdog

    function void watch(longint cycle);
      if (cycle - last_move > opt.stall_cycles && sys_env_busy() != 0) begin
        dump_state("no progress");
        $fatal(1, "WATCHDOG: no beat moved for %0d cycles", opt.stall_cycles);
      end
      if (akb_report::stop_requested || rc_log::stop_requested) begin
        dump_state("failures");
        $fatal(1, "stopped after %0d failures", errors());
      end
    endfunction

    function void dump_state(string why);
      $display("TB STATE (%s) at cycle %0d: %s", why, rc_vif.cycle, sys_env_state());
      $display(
          "  engine: requests %0d answered %0d, activity %0d, QPs %0d, records %0d, reports %0d",
          requests, answers, act_beats, mbqp_beats, records, reports);
      $display("  encoder: beats in %0d, beats out %0d, packets checked %0d, records checked %0d",
               in_beats, out_beats, ec.board.packets_checked, ec.board.stat_checked);
      if (akb_rc_tb_pkg::rc_model_finish() != 0)
        $display("  engine model: %s", akb_rc_tb_pkg::rc_model_error());
      $display(
          "  ports: req %b/%b act %b/%b sqp %b/%b mbqp %b/%b rpt %b/%b stat %b/%b s %b/%b m %b/%b",
          rc_vif.req_tvalid, rc_vif.req_tready, rc_vif.act_tvalid, rc_vif.act_tready,
          rc_vif.sqp_tvalid, rc_vif.sqp_tready, rc_vif.mbqp_tvalid, rc_vif.mbqp_tready,
          rc_vif.rpt_tvalid, rc_vif.rpt_tready, rc_vif.stat_tvalid, rc_vif.stat_tready,
          ec_vif.s_tvalid, ec_vif.s_tready, ec_vif.m_tvalid, ec_vif.m_tready);
    endfunction

    // ----------------------------------------------------------------------
    // set-up

    task check_ids();
      rc_bus.expect_read(akb_rc_tb_pkg::RegId, RcId, '1, "engine ID");
      rc_bus.expect_read(akb_rc_tb_pkg::RegParams, {
                         9'h0, 7'(RcSlicesInFlight), 7'h0, 9'(RcNumStreams)}, RcParamsMask,
                         "engine PARAMS");
      ec.apb.expect_read(akb_tb_pkg::RegId, akb_tb_pkg::IdValue, '1, "encoder ID");
      ec.apb.expect_read(akb_tb_pkg::RegBuild, {
                         16'(EcMaxWidthMbs), 13'h0, EcHigh422, EcTransform8x8, EcCabac},
                         EcBuildMask, "encoder BUILD");
    endtask

    // CFG0 to CFG11 and a COMMIT for every stream of the case. The engine
    // testbench's monitor sees the writes and commits the model.
    task configure_streams();
      bit [383:0] cfg;
      int stream;
      for (int index = 0;; index++) begin
        stream = sys_env_stream(index, cfg);
        if (stream < 0) break;
        for (int i = 0; i < 12; i++)
        rc_bus.write(akb_rc_tb_pkg::RegCfg0 + 12'(4 * i), cfg[32*i+:32]);
        rc_bus.access(akb_rc_tb_pkg::RegCmd, 1, {
                      16'h0, 8'(stream), 5'h0, 3'(akb_rc_tb_pkg::OpCommit)});
        if (rc_bus.slverr) fail($sformatf("COMMIT of stream %0d was refused", stream));
        streams++;
      end
      if (streams == 0) fail($sformatf("case %s configures no stream", opt.case_name));
    endtask

    task enable_blocks();
      rc_irq_enable = $urandom() & akb_rc_tb_pkg::ErrMask;
      rc_bus.write(akb_rc_tb_pkg::RegIrqEn, rc_irq_enable);
      rc_bus.write(akb_rc_tb_pkg::RegCtrl, 32'h1);
      ec.setup_block();
    endtask

    // The scenario is done and no port holds a beat for 64 cycles
    task wait_drained();
      int quiet = 0;
      while (quiet < 64) begin
        @(posedge rc_vif.clk);
        if (sys_env_busy() != 0 || req_have || act_have || beat_have || rc_vif.sqp_tvalid === 1'b1
            || rc_vif.mbqp_tvalid === 1'b1 || rc_vif.rpt_tvalid === 1'b1 || rc_vif.stat_tvalid === 1'b1
            || ec_vif.m_tvalid === 1'b1)
          quiet = 0;
        else quiet++;
      end
    endtask

    // ----------------------------------------------------------------------
    // end checks

    task check_engine();
      logic [31:0] err;
      logic [31:0] first;
      logic [31:0] expected;
      logic [31:0] status;
      logic [31:0] value;

      if (akb_rc_tb_pkg::rc_model_finish() != 0)
        fail($sformatf("engine model at the end of the test: %s", akb_rc_tb_pkg::rc_model_error()));
      if (akb_rc_tb_pkg::rc_model_pending() != 0)
        fail($sformatf("%0d engine beats were never compared", akb_rc_tb_pkg::rc_model_pending()));
      model_failures = akb_rc_tb_pkg::rc_model_failures();
      if (requests != answers) fail($sformatf("%0d requests, %0d slice QPs", requests, answers));
      if (act_beats != mbqp_beats)
        fail($sformatf("%0d activity beats, %0d macroblock QPs", act_beats, mbqp_beats));

      rc_bus.read(akb_rc_tb_pkg::RegStatus, status);
      if (status[1:0] !== 2'b11 || status[15:8] !== 0)
        fail($sformatf("engine STATUS reads %08x after the test, expected idle and empty", status));

      rc_bus.read(akb_rc_tb_pkg::RegErr, err);
      expected = akb_rc_tb_pkg::rc_model_err_bits() & akb_rc_tb_pkg::ErrMask;
      if ((err & akb_rc_tb_pkg::ErrMask) !== expected)
        fail($sformatf("engine ERR reads %04x, the model expects %04x", err, expected));
      if ((err & opt.rc_err) !== opt.rc_err)
        fail($sformatf("engine ERR reads %04x, the test expects bits %04x set", err, opt.rc_err));
      if ((err & opt.rc_err_clear) !== '0)
        fail($sformatf("engine ERR reads %04x, the test expects bits %04x clear", err, opt.rc_err_clear));
      rc_bus.read(akb_rc_tb_pkg::RegErrFirst, first);
      if (first[31] !== (err != 0) || (first[31] && (first[3:0] == 0 || first[3:0] > 13 || !err[first[3:0]-1])))
        fail($sformatf("engine ERR_FIRST reads %08x with ERR %04x", first, err));
      else if (akb_rc_tb_pkg::rc_model_check_err_first(first) == 0)
        fail(
            $sformatf(
            "engine ERR_FIRST reads %08x, which the model does not expect as the first error", first
            ));
      if (rc_vif.irq !== ((err & rc_irq_enable) != 0))
        fail($sformatf(
             "engine irq_o is %b with ERR %04x and IRQ_EN %04x", rc_vif.irq, err, rc_irq_enable));

      for (int i = 0; i < akb_rc_tb_pkg::NumCounters; i++) begin
        rc_bus.read(akb_rc_tb_pkg::RegCounter0 + 12'(4 * i), value);
        if (value !== akb_rc_tb_pkg::rc_model_counter(i))
          fail($sformatf(
               "%s reads %0d, the model counts %0d",
               akb_rc_tb_pkg::CounterNames[i],
               value,
               akb_rc_tb_pkg::rc_model_counter(
                   i
               )
               ));
      end
      $display("TB ERRORS engine ERR %04x, encoder ERR_STICKY %04x", err,
               akb_tb_pkg::akb_model_dpi_err_sticky(ec.board.model));
    endtask

    // Every packet and record of the encoder matched, then its registers
    task check_encoder();
      logic [31:0] sticky;
      if (akb_tb_pkg::akb_model_dpi_nal_ready(ec.board.model) != 0)
        fail($sformatf(
             "the encoder model has %0d packets that never came out",
             akb_tb_pkg::akb_model_dpi_nal_ready(
                 ec.board.model
             )
             ));
      if (akb_tb_pkg::akb_model_dpi_stat_ready(ec.board.model) != 0)
        fail($sformatf(
             "the encoder model has %0d statistics records that never came out",
             akb_tb_pkg::akb_model_dpi_stat_ready(
                 ec.board.model
             )
             ));
      if (ec.sink.in_packet) fail($sformatf("packet of tag %0d left open", ec.sink.tag));
      ec.check_leftovers();
      ec.check_ctx_checker();
      ec.check_counters("end of test");
      ec.check_idle_and_irq("end of test");
      ec.apb.read(akb_tb_pkg::RegErrSticky, sticky);
      if ((sticky & opt.ec_err) !== opt.ec_err)
        fail($sformatf(
             "encoder ERR_STICKY reads %04x, the test expects bits %04x set", sticky, opt.ec_err));
    endtask

    function void check_scenario();
      string line;
      int failures = sys_env_finish();
      for (int i = 0;; i++) begin
        line = sys_env_message(i);
        if (line == "") break;
        $display("TB SCENARIO %s", line);
      end
      if (failures != 0) fail($sformatf("%0d end checks of the scenario failed", failures));
      if (sys_env_failures() != 0)
        fail($sformatf(
             "%0d scenario checks failed during the run, the latest: %s",
             sys_env_failures(),
             sys_env_error()
             ));
    endfunction

    function void print_targets();
      string line;
      for (int i = 0;; i++) begin
        line = sys_env_target(i);
        if (line == "") break;
        $display("%s", line);
      end
    endfunction

    // ----------------------------------------------------------------------
    // run

    task run();
      build();
      rc_bus.idle();
      ec.apb.idle();
      rc_vif.req_tvalid <= 1'b0;
      rc_vif.act_tvalid <= 1'b0;
      rc_vif.sqp_tready <= 1'b0;
      rc_vif.mbqp_tready <= 1'b0;
      rc_vif.rpt_tready <= 1'b0;
      ec_vif.s_tvalid <= 1'b0;
      ec_vif.m_tready <= 1'b0;
      fork
        run_ports();
      join_none

      // the reset comes from the top
      wait (ec_vif.released >= 3);
      repeat (2) @(posedge rc_vif.clk);
      check_ids();
      configure_streams();
      enable_blocks();

      start_cycle = rc_vif.cycle;
      last_move   = rc_vif.cycle;
      traffic_on  = 1;
      wait_drained();
      traffic_on = 0;
      check_engine();
      check_encoder();
      check_scenario();
      print_targets();

      $display(
          "TB SUMMARY test=%s case=%s seed=%0d streams=%0d cycles=%0d requests=%0d qps=%0d records=%0d reports=%0d packets=%0d aborted=%0d beats_in=%0d errors=%0d",
          opt.test, opt.case_name, opt.seed, streams, rc_vif.cycle - start_cycle, requests,
          mbqp_beats, records, reports, ec.board.packets_checked, ec.board.packets_aborted,
          in_beats, errors());
      if (errors() != 0) $fatal(1, "FAILED %s", opt.test);
      $display("TB END test=%s: no testbench check failed", opt.test);
      $finish;
    endtask
  endclass

endpackage
