// dnb_lsm_err_ref: model of the LSM's error reports, written from the chapter "Register map",
// section "First-error capture", and the chapter "Error table": every error of the table reaches
// the capture; errors of one unit in one cycle become one report, that of the lowest code, which
// carries the others in its further errors (more = errors - 1); the reports of the LSM's
// timeouts and link errors have the LSM state in context bits [2:0]. The test names the errors
// of each decision cycle in order (expect); the environment adds each report it samples
// (observe); check compares the two lists report by report.
class dnb_lsm_err_ref;

  typedef struct {
    dnb_reg_pkg::err_code_e code;
    int unsigned            more;
    int                     state;  // LSM state of the context, -1: not checked
    longint                 cycle;  // cycle sampled (observed reports only)
    logic [31:0]            ctx;    // context (observed reports only)
  } report_t;

  report_t exp_q[$];
  report_t obs_q[$];

  function void clear();
    exp_q.delete();
    obs_q.delete();
  endfunction

  // The codes whose context is the LSM state (table of error codes, chapter "Register map").
  static function bit state_ctx(dnb_reg_pkg::err_code_e code);
    return code inside {dnb_reg_pkg::ERR_PARAM_TIMEOUT, dnb_reg_pkg::ERR_PM_TIMEOUT,
                        dnb_reg_pkg::ERR_PARTNER_LINKERROR, dnb_reg_pkg::ERR_SW_LINKERROR};
  endfunction

  // The errors of one decision cycle, all detected in the given LSM state: one report.
  function void expect_errors(dnb_reg_pkg::err_code_e codes[$], dnb_pkg::lsm_state_e state);
    report_t r;
    if (codes.size() == 0) return;
    r.code = codes[0];
    foreach (codes[i]) if (codes[i] < r.code) r.code = codes[i];
    r.more  = unsigned'(codes.size() - 1);
    r.state = state_ctx(r.code) ? int'(state) : -1;
    r.cycle = -1;
    r.ctx   = '0;
    exp_q.push_back(r);
  endfunction

  function void observe(dnb_reg_pkg::err_report_t rep, longint cycle);
    report_t r;
    r.code  = rep.code;
    r.more  = 32'(rep.more);
    r.state = int'(rep.err_context[2:0]);
    r.cycle = cycle;
    r.ctx   = rep.err_context;
    obs_q.push_back(r);
  endfunction

  // Errors the observed reports stand for (each report 1 + more).
  function int unsigned observed_errors();
    int unsigned n = 0;
    foreach (obs_q[i]) n += 1 + obs_q[i].more;
    return n;
  endfunction

  function string show(report_t r);
    return $sformatf("%s more %0d state %0d", r.code.name(), r.more, r.state);
  endfunction

  // Returns an empty string when the observed reports are the expected ones, else what differs.
  function string check();
    string msg = "";
    int    n = (exp_q.size() > obs_q.size()) ? exp_q.size() : obs_q.size();
    for (int i = 0; i < n; i++) begin
      if (i >= obs_q.size()) begin
        msg = {msg, $sformatf(" [%0d] expected %s, no report;", i, show(exp_q[i]))};
      end else if (i >= exp_q.size()) begin
        msg = {
          msg, $sformatf(" [%0d] unexpected report %s at %0d;", i, show(obs_q[i]), obs_q[i].cycle)
        };
      end else if ((obs_q[i].code != exp_q[i].code) || (obs_q[i].more != exp_q[i].more) ||
                   ((exp_q[i].state >= 0) && (obs_q[i].state != exp_q[i].state))) begin
        msg = {
          msg,
          $sformatf(
              " [%0d] expected %s, reported %s at %0d;",
              i,
              show(
                  exp_q[i]
              ),
              show(
                  obs_q[i]
              ),
              obs_q[i].cycle
          )
        };
      end
    end
    return msg;
  endfunction

endclass
