// Key-equation solver testbench

// Testbench processes keep state in initialised variables, update it with blocking
// assignments and sample reset as data.
/* verilator lint_off PROCASSINIT */
/* verilator lint_off BLKSEQ */
/* verilator lint_off SYNCASYNCNET */

module tb_fkes #(
    parameter int SYMS = 100,
    parameter int LATENCY = 16
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bd_defs.vh"
  `include "bd_fkes.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int ORDER = 1023;
  localparam int CATEGORIES = 7;
  localparam longint WATCHDOG_CYCLES = 2_000_000;
  localparam int PROGRESS = 2000;

  // Spacing phases by vector index: the fewest cycles between codewords at this width, its
  // line pattern, one cycle more, the 20-symbol layout pattern, then random
  localparam int GAP = BD_CW_SYMS / SYMS;
  localparam int PHASE_LINE = 4000;
  localparam int PHASE_SLOW = 10000;
  localparam int PHASE_LAYOUT = 11000;
  localparam int PHASE_RANDOM = 12000;
  localparam int LAYOUT_SYMS = (SYMS < 20) ? SYMS : 20;

  typedef struct {
    int category;
    int count;
    int syn[BD_FKES_SYNS];
    int lambda[BD_FKES_LAMBDAS];
    int omega[BD_FKES_OMEGAS];
  } vector_t;

  typedef struct {
    int index;
    longint cycle;
  } pending_t;

  string names[CATEGORIES] = '{"directed", "random", "over", "burst", "parity", "lane", "noise"};

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic syn_valid = 1'b0;
  logic [BD_FKES_SYN_W-1:0] syn = '0;
  int syn_index = 0;
  logic drive_valid = 1'b0;
  logic [BD_FKES_SYN_W-1:0] drive_syn = '0;
  int drive_index = 0;
  wire fkes_valid;
  wire [BD_FKES_LAMBDA_W-1:0] fkes_lambda;
  wire [BD_FKES_OMEGA_W-1:0] fkes_omega;
  wire [BD_FKES_DEG_W-1:0] fkes_deg;
  wire fkes_fail;

  int gf_exp[2*ORDER];
  int gf_log[ORDER+1];
  vector_t vectors[$];
  pending_t pending[$];
  longint cycle = 0;
  int passed = 0;
  int failed = 0;
  int dropped = 0;
  int resets = 0;
  int ignored = 0;
  int results = 0;
  int latency_min = 1 << 30;
  int latency_max = 0;
  int over_seen = 0;
  int over_fail = 0;
  int over_reject = 0;
  int over_miscorrect = 0;
  int category_seen[CATEGORIES];

  bd_fkes dut (
      .clk(clk),
      .rst_n(rst_n),
      .bd_fsyn_syn_valid(syn_valid),
      .bd_fsyn_syn(syn),
      .bd_fkes_valid(fkes_valid),
      .bd_fkes_lambda(fkes_lambda),
      .bd_fkes_omega(fkes_omega),
      .bd_fkes_deg(fkes_deg),
      .bd_fkes_fail(fkes_fail)
  );

  bind bd_fkes bd_fkes_checker #(
      .SYMS(SYMS)
  ) u_checker (
      .clk(clk),
      .rst_n(rst_n),
      .bd_fsyn_syn_valid(bd_fsyn_syn_valid),
      .bd_fkes_valid(bd_fkes_valid),
      .bd_fkes_lambda(bd_fkes_lambda),
      .bd_fkes_omega(bd_fkes_omega),
      .bd_fkes_deg(bd_fkes_deg),
      .bd_fkes_fail(bd_fkes_fail),
      .bd_fkes_next_engine(bd_fkes_next_engine),
      .bd_fkes_eng_start(bd_fkes_eng_start),
      .bd_fkes_eng_busy(bd_fkes_eng_busy),
      .bd_fkes_eng_last(bd_fkes_eng_last)
  );

  always #1 clk = ~clk;

  // Field arithmetic from log tables
  // Elements are carried in int, so only the low ten bits of an argument are read.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic void build_tables();
    int value = 1;
    for (int power = 0; power < ORDER; power++) begin
      gf_exp[power] = value;
      gf_exp[power+ORDER] = value;
      gf_log[value] = power;
      value = value << 1;
      if ((value & 'h400) != 0) value = value ^ int'(BD_GF_POLY);
    end
  endfunction

  function automatic int gf_mul(int a, int b);
    if (a == 0 || b == 0) return 0;
    return gf_exp[gf_log[a]+gf_log[b]];
  endfunction

  function automatic int gf_inv(int a);
    return gf_exp[(ORDER-gf_log[a])%ORDER];
  endfunction

  function automatic int gf_pow(int power);
    int reduced = power % ORDER;
    if (reduced < 0) reduced += ORDER;
    return gf_exp[reduced];
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  function automatic int coef(logic [BD_FKES_LAMBDA_W-1:0] bus, int index);
    return int'(bus[index*BD_SYM_W+:BD_SYM_W]);
  endfunction

  // Evaluate a polynomial given as coefficients at x
  function automatic int poly_eval(int poly[], int x);
    int acc = 0;
    for (int i = poly.size() - 1; i >= 0; i--) acc = gf_mul(acc, x) ^ poly[i];
    return acc;
  endfunction

  // Chien search over the 544 positions and Forney values
  // Returns 1 when the roots number the degree and the error values they give
  // reproduce the received syndromes.
  function automatic int chien_forney(vector_t vec, int lambda[], int omega[], int degree,
                                      output int roots);
    int deriv  [];
    int found  [BD_FKES_SYNS];
    int power;
    int x_inv;
    int slope;
    int value;
    int ok = 1;
    deriv = new[lambda.size()];
    for (int i = 0; i < lambda.size(); i++) begin
      deriv[i] = (i % 2 == 0 && i + 1 < lambda.size()) ? lambda[i+1] : 0;
    end
    roots = 0;
    found = '{default: 0};
    for (int position = 0; position < BD_CW_SYMS; position++) begin
      power = BD_CW_SYMS - 1 - position;
      x_inv = gf_pow(-power);
      if (poly_eval(lambda, x_inv) == 0) begin
        roots++;
        slope = poly_eval(deriv, x_inv);
        value = slope == 0 ? 0 : gf_mul(poly_eval(omega, x_inv), gf_inv(slope));
        if (value == 0) ok = 0;
        for (int j = 1; j <= BD_FKES_SYNS; j++) begin
          found[j-1] ^= gf_mul(value, gf_pow(j * power));
        end
      end
    end
    if (roots != degree) ok = 0;
    for (int j = 0; j < BD_FKES_SYNS; j++) if (found[j] != vec.syn[j]) ok = 0;
    return ok;
  endfunction

  // Read the vector file
  task automatic load_vectors(string path);
    int fd;
    int got;
    vector_t vec;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "FAIL tb_fkes: cannot open %s", path);
    forever begin
      got = $fscanf(fd, "%d %d", vec.category, vec.count);
      if (got != 2) break;
      for (int j = 0; j < BD_FKES_SYNS; j++) got += $fscanf(fd, "%h", vec.syn[j]);
      for (int j = 0; j < BD_FKES_LAMBDAS; j++) got += $fscanf(fd, "%h", vec.lambda[j]);
      for (int j = 0; j < BD_FKES_OMEGAS; j++) got += $fscanf(fd, "%h", vec.omega[j]);
      if (got != 2 + BD_FKES_SYNS + BD_FKES_LAMBDAS + BD_FKES_OMEGAS) begin
        $fatal(1, "FAIL tb_fkes: short line %0d in %s", vectors.size() + 1, path);
      end
      vectors.push_back(vec);
    end
    $fclose(fd);
  endtask

  function automatic logic [BD_FKES_SYN_W-1:0] pack(vector_t vec);
    logic [BD_FKES_SYN_W-1:0] bus;
    for (int j = 0; j < BD_FKES_SYNS; j++) bus[j*BD_SYM_W+:BD_SYM_W] = vec.syn[j][BD_SYM_W-1:0];
    return bus;
  endfunction

  function automatic logic [BD_FKES_SYN_W-1:0] noise();
    logic [BD_FKES_SYN_W-1:0] bus;
    for (int j = 0; j < BD_FKES_SYN_W; j += 32) bus[j+:32] = $urandom;
    return bus;
  endfunction

  // Check one result against its vector
  function automatic void check(pending_t entry, int latency);
    vector_t vec = vectors[entry.index];
    int lambda[] = new[BD_FKES_LAMBDAS];
    int omega[] = new[BD_FKES_OMEGAS];
    int scale;
    int roots;
    int good;
    string why = "";
    for (int i = 0; i < BD_FKES_LAMBDAS; i++) lambda[i] = coef(fkes_lambda, i);
    for (int i = 0; i < BD_FKES_OMEGAS; i++) omega[i] = coef({10'd0, fkes_omega}, i);
    category_seen[vec.category]++;
    if (latency != LATENCY) why = $sformatf("latency %0d", latency);
    else if (lambda[0] == 0) why = "Lambda_0 is zero";
    else if (vec.count <= BD_FKES_T) begin
      // Normalise by Lambda_0 and compare with the reference
      scale = gf_inv(lambda[0]);
      for (int i = 0; i < BD_FKES_LAMBDAS; i++) lambda[i] = gf_mul(lambda[i], scale);
      for (int i = 0; i < BD_FKES_OMEGAS; i++) omega[i] = gf_mul(omega[i], scale);
      if (fkes_fail) why = "fail set";
      else if (int'(fkes_deg) != vec.count) why = $sformatf("deg %0d", fkes_deg);
      else begin
        for (int i = 0; i < BD_FKES_LAMBDAS; i++) begin
          if (lambda[i] != vec.lambda[i])
            why = $sformatf("Lambda_%0d %03x expected %03x", i, lambda[i], vec.lambda[i]);
        end
        for (int i = 0; i < BD_FKES_OMEGAS; i++) begin
          if (omega[i] != vec.omega[i])
            why = $sformatf("Omega_%0d %03x expected %03x", i, omega[i], vec.omega[i]);
        end
        if (why == "" && chien_forney(vec, lambda, omega, vec.count, roots) == 0) begin
          why = $sformatf("Chien and Forney disagree (%0d roots)", roots);
        end
      end
    end else begin
      // Beyond t: a fail, a locator the Chien search rejects, or a true miscorrection
      over_seen++;
      if (fkes_fail) over_fail++;
      else begin
        good = chien_forney(vec, lambda, omega, int'(fkes_deg), roots);
        if (roots != int'(fkes_deg)) over_reject++;
        else if (good != 0) over_miscorrect++;
        else
          why = $sformatf(
              "accepted locator of degree %0d does not explain the syndromes", fkes_deg
          );
      end
    end
    if (why == "") passed++;
    else begin
      failed++;
      $display("FAIL tb_fkes: vector %0d (%s, %0d errors) at cycle %0d: %s", entry.index,
               names[vec.category], vec.count, cycle, why);
    end
    if ((passed + failed) % PROGRESS == 0) begin
      $display("tb_fkes: %0d results checked, %0d failed, cycle %0d", passed + failed, failed,
               cycle);
    end
  endfunction

  // Count cycles and stop a run that hangs
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL tb_fkes: watchdog at cycle %0d", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  // Drop what is in flight when reset asserts
  always @(negedge rst_n) begin
    dropped += pending.size();
    pending.delete();
  end

  // Match results to codewords
  always @(posedge clk) begin : match
    pending_t entry;
    int latency;
    if (fkes_valid) begin
      if (!rst_n || pending.size() == 0) begin
        failed++;
        $display("FAIL tb_fkes: result with no codeword in flight at cycle %0d", cycle);
      end else begin
        entry   = pending.pop_front();
        latency = int'(cycle - entry.cycle);
        if (latency < latency_min) latency_min = latency;
        if (latency > latency_max) latency_max = latency;
        results++;
        check(entry, latency);
      end
    end
    if (pending.size() != 0 && cycle - pending[0].cycle > longint'(LATENCY)) begin
      failed++;
      $display("FAIL tb_fkes: no result for vector %0d sent at cycle %0d", pending[0].index,
               pending[0].cycle);
      void'(pending.pop_front());
    end
    if (rst_n && syn_valid) pending.push_back('{syn_index, cycle});
    else if (!rst_n && syn_valid && syn_index < 0) ignored++;
    else if (!rst_n && syn_valid) dropped++;
  end

  // Register the solver inputs
  // Driving the solver from a plain flop lets the simulator settle its logic once a cycle.
  always @(posedge clk) begin
    syn_valid <= drive_valid;
    syn <= drive_syn;
    syn_index <= drive_index;
  end

  // Drive one codeword, from a rising edge, for the solver to take one cycle later
  task automatic send(int index);
    drive_valid <= 1'b1;
    drive_syn   <= pack(vectors[index]);
    drive_index <= index;
    @(posedge clk);
    drive_valid <= 1'b0;
    drive_syn   <= noise();
  endtask

  // Drive a spare codeword that reset must swallow
  task automatic send_spare(int index);
    drive_valid <= 1'b1;
    drive_syn   <= pack(vectors[index]);
    drive_index <= -1;
    @(posedge clk);
    drive_valid <= 1'b0;
    drive_syn   <= noise();
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // Reset in mid-stream, then send the next codeword in the first cycle after it
  task automatic reset_pulse(int index);
    idle($urandom_range(0, LATENCY + 1));
    #0.3;
    rst_n = 1'b0;
    resets++;
    @(posedge clk);
    idle($urandom_range(0, 3));
    if ($urandom_range(0, 1) == 1) send_spare($urandom_range(0, vectors.size() - 1));
    idle($urandom_range(0, 1));
    send(index);
    #0.5;
    rst_n = 1'b1;
  endtask

  // Cycles between the last lines of codewords n - 1 and n on a line of the given width
  function automatic int line_gap(int index, int width);
    return (BD_CW_SYMS * (index + 1) - 1) / width - (BD_CW_SYMS * index - 1) / width;
  endfunction

  // Spacing before codeword n
  function automatic int spacing(int index);
    int roll;
    if (index < PHASE_LINE) return GAP;
    if (index < PHASE_SLOW) return line_gap(index, SYMS);
    if (index < PHASE_LAYOUT) return GAP + 1;
    if (index < PHASE_RANDOM) return line_gap(index, LAYOUT_SYMS);
    roll = $urandom_range(0, 99);
    if (roll < 60) return GAP;
    if (roll < 85) return GAP + 1;
    if (roll < 98) return $urandom_range(GAP + 2, GAP + 35);
    return $urandom_range(GAP + 36, GAP + 195);
  endfunction

  function automatic bit reset_before(int index);
    if (index == 1000 || index == 5000 || index == 10500 || index == 11500) return 1'b1;
    return index > PHASE_RANDOM && $urandom_range(0, 699) == 0;
  endfunction

  initial begin
    string path;
    build_tables();
    $display("tb_fkes: SYMS=%0d, codewords at least %0d cycles apart, latency %0d expected", SYMS,
             GAP, LATENCY);
    if (BD_FKES_LAT != LATENCY) begin
      $display("FAIL tb_fkes: solver states a latency of %0d, expected %0d", BD_FKES_LAT, LATENCY);
      $display("0 passed, 1 failed");
      $fatal(1, "latency");
    end
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "FAIL tb_fkes: +vectors=<file> missing");
    load_vectors(path);
    $display("tb_fkes: %0d vectors from %s", vectors.size(), path);

    // Assert reset before the first edge, then leave it and send the first codeword
    drive_syn = noise();
    #0.1;
    rst_n = 1'b0;
    idle(3);
    send(0);
    #0.5;
    rst_n = 1'b1;
    for (int index = 1; index < vectors.size(); index++) begin
      if (reset_before(index)) reset_pulse(index);
      else begin
        idle(spacing(index) - 1);
        send(index);
      end
    end
    idle(LATENCY + 4);

    // Summary
    failed += dut.u_checker.failures;
    if (pending.size() != 0) begin
      failed++;
      $display("FAIL tb_fkes: %0d codewords without a result", pending.size());
    end
    if (results + dropped != vectors.size()) begin
      failed++;
      $display("FAIL tb_fkes: %0d results and %0d dropped for %0d vectors", results, dropped,
               vectors.size());
    end
    for (int c = 0; c < CATEGORIES; c++)
    $display("tb_fkes: %-8s %0d results", names[c], category_seen[c]);
    $display("tb_fkes: %0d resets dropped %0d codewords, %0d spare codewords ignored in reset",
             resets, dropped, ignored);
    $display("MEASURED fkes latency min %0d max %0d cycles over %0d results", latency_min,
             latency_max, results);
    $display(
        "MEASURED fkes beyond t: %0d patterns, %0d fail, %0d rejected by Chien, %0d miscorrected",
        over_seen, over_fail, over_reject, over_miscorrect);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_fkes failed");
    $finish;
  end

endmodule

/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on BLKSEQ */
/* verilator lint_on PROCASSINIT */
