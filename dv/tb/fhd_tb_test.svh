// Test base

class fhd_test_base;
  string name;
  fhd_env env;

  function new(string name = "base");
    this.name = name;
  endfunction

  // Take the environment before the first reset
  virtual function void attach(fhd_env env);
    this.env = env;
  endfunction

  // Print a progress line
  function void progress(string text);
    $display("[cycle %0d] %s: %s", env.sys.cycle, name, text);
    $fflush();
  endfunction

  virtual task run();
  endtask
endclass
