// dnb_component: common base class of every component of the environment (drivers, monitors,
// agents, reference model, scoreboard, coverage collectors). dnb_env keeps a list of them:
// dnb_env::start() runs each component's run() in its own thread, dnb_env::drain() calls drain()
// of each at the end of the body, dnb_env::report() calls report() of each.
//   run()     started once, at time zero after build, before bring-up; may loop forever.
//   drain()   returns when the component has nothing pending (every request answered, queues
//             empty), waiting at most max_cycles of its own clock; fails the test otherwise.
//   report()  end-of-test checks and summary; a failed check calls fail().
// name is unique in the environment ("A.apb", "B.s_axi_mst", ...); die is DIE_A, DIE_B or -1.
virtual class dnb_component;

  string name;
  int die;

  function new(string inst_name, int die_idx = -1);
    this.name = inst_name;
    this.die  = die_idx;
  endfunction

  virtual task run();
  endtask

  virtual task drain(int max_cycles);
  endtask

  virtual function void report();
  endfunction

  function void fail(string msg);
    dnb_tb_log::fail({name, ": ", msg});
  endfunction

  function void info(string msg, int lvl = 1);
    dnb_tb_log::info(name, msg, lvl);
  endfunction

endclass
