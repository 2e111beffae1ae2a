// Solver model against the vector file

module tb_solve_model;
  import tce_pkg::*;
  import tb_solve_model_pkg::*;

  localparam int NL = MAX_LAYERS;

  initial begin
    string        path;
    int           en_irc;
    int           fd;
    int           count;
    int           differ;
    tb_solver     solver;
    tb_solve_in_t in;
    tb_solution_t sol;

    count  = 0;
    differ = 0;
    solver = new();
    if (!$value$plusargs("vectors=%s", path)) path = "dv/tests/cases/solve/vectors_default.txt";
    if (!$value$plusargs("en_irc=%d", en_irc)) en_irc = 1;
    $display("tb_solve_model: class library against %s, IRC %0d", path, en_irc);
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL tb_solve_model: cannot open %s", path);
      $finish;
    end

    forever begin
      int modes[NL];
      int valid;
      int got;
      int mismatches;
      int exp_fallback;
      int exp_w_exp[NL];
      int exp_re;
      int exp_im;
      int exp_nv_mant[NL];
      int exp_nv_exp[NL];
      int exp_sat;
      bit irc_any;
      bit mmse_any;

      // Read one segment and its expected record
      if ($fscanf(fd, "%d", modes[0]) != 1) break;
      for (int l = 1; l < NL; l++) got = $fscanf(fd, "%d", modes[l]);
      got = $fscanf(fd, "%d %d %d %d %d", valid, in.h_exp, in.noise_mant, in.noise_exp, in.cov_exp);
      for (int l = 0; l < NL; l++) begin
        in.valid[l] = valid[l];
        for (int a = 0; a < MAX_ANT; a++) got = $fscanf(fd, "%d %d", in.h_re[l][a], in.h_im[l][a]);
      end
      for (int k = 0; k < 36; k++) got = $fscanf(fd, "%d %d", in.cov_re[k], in.cov_im[k]);

      // Segment mode from the strongest valid layer
      irc_any  = 1'b0;
      mmse_any = 1'b0;
      for (int l = 0; l < NL; l++) begin
        if (valid[l] && modes[l] == 2) irc_any = 1'b1;
        if (valid[l] && (modes[l] == 1 || modes[l] == 2)) mmse_any = 1'b1;
      end
      in.mode = (irc_any && en_irc != 0) ? SOLVE_IRC : mmse_any ? SOLVE_MMSE : SOLVE_MRC;
      sol = solver.solve_segment(in);

      // Compare every field
      got = $fscanf(fd, "%d", exp_fallback);
      for (int l = 0; l < NL; l++) got = $fscanf(fd, "%d", exp_w_exp[l]);
      mismatches = 0;
      if ((exp_fallback != 0) != sol.fallback) mismatches++;
      for (int l = 0; l < NL; l++) if (exp_w_exp[l] != sol.w_exp[l]) mismatches++;
      for (int l = 0; l < NL; l++) begin
        if (exp_fallback[l] != sol.fell_back[l]) mismatches++;
        for (int a = 0; a < MAX_ANT; a++) begin
          got = $fscanf(fd, "%d %d", exp_re, exp_im);
          if (exp_re != int'(sol.w_re[l][a]) || exp_im != int'(sol.w_im[l][a])) mismatches++;
        end
      end
      for (int l = 0; l < NL; l++) got = $fscanf(fd, "%d", exp_nv_mant[l]);
      for (int l = 0; l < NL; l++) got = $fscanf(fd, "%d", exp_nv_exp[l]);
      got = $fscanf(fd, "%d", exp_sat);
      if (got != 1) begin
        $display("FAIL tb_solve_model: segment %0d is cut short", count);
        $finish;
      end
      for (int l = 0; l < NL; l++) begin
        if (exp_nv_mant[l] != sol.nv_mant[l] || exp_nv_exp[l] != sol.nv_exp[l]) mismatches++;
      end
      if ((exp_sat != 0) != sol.saturated) mismatches++;
      if (mismatches != 0) begin
        differ++;
        if (differ <= 10) begin
          $display(
              "tb_solve_model: segment %0d differs in %0d fields (w_exp0 %0d/%0d, nv0 %0d^%0d/%0d^%0d, fallback %0d/%0d, candidate %0d)",
              count, mismatches, sol.w_exp[0], exp_w_exp[0], sol.nv_mant[0], sol.nv_exp[0],
              exp_nv_mant[0], exp_nv_exp[0], sol.fallback, exp_fallback, sol.candidate);
        end
      end
      count++;
      if (count % 100 == 0) $display("tb_solve_model: %0d segments compared", count);
    end
    $fclose(fd);

    $display("tb_solve_model: %0d segments, %0d differ from the vector file", count, differ);
    if (count == 0) $display("FAIL tb_solve_model: no segment read");
    else if (differ != 0 || tb_errors != 0)
      $display("FAIL tb_solve_model: %0d segments differ", differ);
    else $display("PASS tb_solve_model");
    $finish;
  end
endmodule
