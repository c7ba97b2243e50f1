// Cycle intervals and the PERF lines that the Makefile collects
class afl_perf;

  virtual afl_sys_vif sys;
  longint unsigned start_cycles[string];
  longint unsigned stop_cycles[string];

  function new(virtual afl_sys_vif sys);
    this.sys = sys;
  endfunction

  function void start(string name);
    start_cycles[name] = sys.cycle;
    stop_cycles.delete(name);
  endfunction

  function void stop(string name);
    if (!start_cycles.exists(name)) afl_log::error("perf", $sformatf("%s stopped before it started", name));
    stop_cycles[name] = sys.cycle;
  endfunction

  function longint unsigned cycles(string name);
    if (!start_cycles.exists(name) || !stop_cycles.exists(name)) begin
      afl_log::error("perf", $sformatf("%s has no complete interval", name));
      return 0;
    end
    return stop_cycles[name] - start_cycles[name];
  endfunction

  // One line per figure: PERF <name> <value>
  function void report(string name, real value);
    $display("PERF %s %0.3f", name, value);
  endfunction

  function void report_cycles(string name);
    $display("PERF %s_cycles %0d", name, cycles(name));
  endfunction

  // Work units per cycle over the named interval
  function real rate(string name, real units);
    longint unsigned elapsed = cycles(name);
    return elapsed == 0 ? 0.0 : units / real'(elapsed);
  endfunction

  function void report_rate(string name, string interval, real units);
    report(name, rate(interval, units));
  endfunction

endclass
