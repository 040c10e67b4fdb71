// Plusargs and vector scripts shared by the testbenches of the equalizer start.
package abt_rxeq_vectors_pkg;

  localparam string ScriptDir = "dv/unit/rxeq";

  // Recorded channel and noise draw of one run
  typedef struct {
    string dir;
    string channel;
    int    seed;
    int    pair;
    bit    rate_2g5;
  } vector_options_t;

  function automatic vector_options_t read_options(string default_dir);
    vector_options_t options;
    options.rate_2g5 = $test$plusargs("rate2g5");
    if (!$value$plusargs("vecdir=%s", options.dir)) options.dir = default_dir;
    if (!$value$plusargs("channel=%s", options.channel)) options.channel = "ref100m";
    if (!$value$plusargs("vecseed=%d", options.seed)) options.seed = 1;
    if (!$value$plusargs("pair=%d", options.pair)) options.pair = 1;
    return options;
  endfunction

  // Arguments of a vector script, the pair left out where the bench runs all four.
  function automatic string script_args(vector_options_t options, bit with_pair);
    string args;
    args = $sformatf(
        "%s --seed %0d --rate %s --channel %s",
        options.dir,
        options.seed,
        options.rate_2g5 ? "2g5" : "5g",
        options.channel
    );
    if (with_pair) args = $sformatf("%s --pair %0d", args, options.pair);
    return args;
  endfunction

  // Exit code of one step of a vector script
  function automatic int run_script(string script, string step, string args);
    string command;
    command = {"python3 ", ScriptDir, "/", script, " "};
    if (step.len() > 0) command = {command, step, " "};
    return $system({command, args});
  endfunction

  // Vectors the bench cannot run without, so a failure ends the test.
  task automatic generate_vectors(string script, string step, string args, string what);
    int rc;
    rc = run_script(script, step, args);
    if (rc != 0) begin
      $display("%s failed with %0d", what, rc);
      $display("TEST FAILED");
      $fatal(1);
    end
  endtask

endpackage
