// dnb_env: the environment of the two-die testbench. Holds the handles of both dies (dnb_die) and
// the list of components (dnb_component): the APB driver of each die, and the traffic components
// (AXI4 and AXI4-Stream agents, reference model, scoreboard) registered in build(). start() runs
// every component's run() in its own thread, drain() waits for each to have nothing pending,
// report() collects their end-of-test checks. Components are found by name with find(). The
// reference model (model) and the scoreboard (scoreboard) are built after the registered
// components and connected to the AXI4 and AXI4-Stream agents' listeners; the coverage collector
// (coverage) samples the testbench interfaces of both dies.
class dnb_env;

  dnb_tb_cfg cfg;
  dnb_die die[NUM_DIES];
  dnb_component components[$];
  dnb_ref_model model;
  dnb_scoreboard scoreboard;
  dnb_cov_collector coverage;
  protected bit started = 1'b0;

  function new(dnb_tb_cfg tb_cfg, dnb_die die_a, dnb_die die_b);
    this.cfg   = tb_cfg;
    die[DIE_A] = die_a;
    die[DIE_B] = die_b;
  endfunction

  // Add a component; names must be unique. Components added after start() are started at once.
  function void add(dnb_component c);
    if (c == null) dnb_tb_log::fail("dnb_env: null component added");
    if (find(c.name) != null) dnb_tb_log::fail({"dnb_env: duplicate component name ", c.name});
    components.push_back(c);
    if (started) launch(c);
  endfunction

  function dnb_component find(string name);
    foreach (components[i]) begin
      if (components[i].name == name) return components[i];
    end
    return null;
  endfunction

  // Create the components of both dies.
  virtual function void build();
    foreach (die[d]) begin
      die[d].apb = new({die[d].name, ".apb"}, d, die[d].apb_vif, cfg.apb_timeout);
      add(die[d].apb);
    end
    // >>> Registration of the traffic components (agents, reference model, scoreboard):
    //     one line per builder, which creates its components for both dies and calls add(),
    //     e.g.   dnb_traffic_builder::build(this);
    // AXI4 and AXI4-Stream agents of each die: <die>.s_axi_mst, .m_axi_mem, .s_axis_src,
    // .m_axis_sink (dnb_axi_agent_builder).
    foreach (die[d]) begin
      dnb_component agents[$];
      dnb_axi_agent_builder::create(die[d], agents);
      foreach (agents[i]) add(agents[i]);
    end
    // <<< end of registration
    build_checkers();
  endfunction

  // The reference model and the scoreboard, connected to the agents of both dies
  // ("<die>.s_axi_mst": requests to the model, completions to the scoreboard; "<die>.m_axi_mem":
  // observed writes to the scoreboard; "<die>.s_axis_src": accepted stream transfers to the
  // model; "<die>.m_axis_sink": received stream transfers to the scoreboard). Without registered
  // agents they stay unconnected and see no traffic.
  protected function void build_checkers();
    model = new("ref_model", die[DIE_A].cfg, die[DIE_B].cfg);
    scoreboard = new("scoreboard", die[DIE_A], die[DIE_B], cfg.lclk_ps);
    model.connect(scoreboard);
    add(model);
    add(scoreboard);
    coverage = new("coverage", die[DIE_A], die[DIE_B]);
    add(coverage);
    foreach (die[d]) begin
      dnb_axis_source src;
      dnb_axis_sink   sink;
      src  = source(d);
      sink = stream_sink(d);
      if (src != null && sink != null) begin
        dnb_ref_stream_listener src_l;
        dnb_sb_stream_listener  sink_l;
        src_l  = new(model, d);
        sink_l = new(scoreboard, d);
        src.add_listener(src_l);
        sink.add_listener(sink_l);
      end
    end
    foreach (die[d]) begin
      dnb_axi_master mst;
      dnb_axi_memory mem;
      mst = master(d);
      mem = memory(d);
      if (mst == null || mem == null) begin
        dnb_tb_log::info(
            "env", {
            "no AXI4 agents on die ", die[d].name, ": model and scoreboard not connected there"});
        continue;
      end
      begin
        dnb_ref_accept_listener accept_l;
        dnb_sb_done_listener done_l;
        dnb_sb_write_listener write_l;
        accept_l = new(model, d);
        done_l   = new(scoreboard, d);
        write_l  = new(scoreboard, d);
        mst.add_request_listener(accept_l);
        mst.add_done_listener(done_l);
        mem.add_listener(write_l);
      end
    end
  endfunction

  // The AXI4 manager agent on die d's subordinate port, or null.
  function dnb_axi_master master(int d);
    dnb_axi_master m;
    dnb_component  c;
    c = find({die[d].name, ".s_axi_mst"});
    if (c == null || !$cast(m, c)) return null;
    return m;
  endfunction

  // The AXI4 memory agent on die d's manager port, or null.
  function dnb_axi_memory memory(int d);
    dnb_axi_memory m;
    dnb_component  c;
    c = find({die[d].name, ".m_axi_mem"});
    if (c == null || !$cast(m, c)) return null;
    return m;
  endfunction

  // The AXI4-Stream source on die d's s_axis, or null.
  function dnb_axis_source source(int d);
    dnb_axis_source s;
    dnb_component   c;
    c = find({die[d].name, ".s_axis_src"});
    if (c == null || !$cast(s, c)) return null;
    return s;
  endfunction

  // The AXI4-Stream sink on die d's m_axis, or null.
  function dnb_axis_sink stream_sink(int d);
    dnb_axis_sink s;
    dnb_component c;
    c = find({die[d].name, ".m_axis_sink"});
    if (c == null || !$cast(s, c)) return null;
    return s;
  endfunction

  protected function void launch(dnb_component c);
    fork
      c.run();
    join_none
  endfunction

  function void start();
    started = 1'b1;
    foreach (components[i]) launch(components[i]);
  endfunction

  task drain(int max_cycles);
    foreach (components[i]) components[i].drain(max_cycles);
  endtask

  function void report();
    foreach (components[i]) components[i].report();
  endfunction

endclass
