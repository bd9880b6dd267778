// Saturation helpers and the update schedule of the solver datapath

// Signed saturation to 18 bits of a sign-extended 48-bit value
function [BZ_MANT_W-1:0] sol_sat18;
  input [47:0] x;
  begin
    if (x[47] && !(&x[46:BZ_MANT_W-1])) begin
      sol_sat18 = {1'b1, {(BZ_MANT_W - 1) {1'b0}}};
    end else if (!x[47] && (|x[46:BZ_MANT_W-1])) begin
      sol_sat18 = {1'b0, {(BZ_MANT_W - 1) {1'b1}}};
    end else begin
      sol_sat18 = x[BZ_MANT_W-1:0];
    end
  end
endfunction

// Unsigned saturation to 17 bits of a sign-extended 48-bit value
function [BZ_SOL_DIAG_W-1:0] sol_usat17;
  input [47:0] x;
  begin
    if (x[47]) begin
      sol_usat17 = {BZ_SOL_DIAG_W{1'b0}};
    end else if (|x[46:BZ_SOL_DIAG_W]) begin
      sol_usat17 = {BZ_SOL_DIAG_W{1'b1}};
    end else begin
      sol_usat17 = x[BZ_SOL_DIAG_W-1:0];
    end
  end
endfunction

// Update schedule of the LDL columns. Column col updates the factor sums
// P[i][jj] (kind 0, jj > col) and the forward-substitution sums X[i][c]
// (kind 1, i > col, c < col or c = 8) with one complex product each. Jobs are
// numbered critical first: the eight entries that column col + 1 reads at
// its stage 0. Job q runs on complex multiplier q % ncm in phase q / ncm, so
// every multiplier serves up to four consecutive cycles of a subcarrier.
// The critical jobs fit in phases 0 to BZ_SOL_SLACK.
localparam integer BZ_SOL_KIND_P = 0;
localparam integer BZ_SOL_KIND_X = 1;
localparam integer BZ_SOL_NCRIT = 8;
localparam integer BZ_SOL_SLACK = BZ_SOL_COL_LAT - 13;

function integer sol_code;
  input integer kind;
  input integer row;
  input integer idx;
  begin
    sol_code = kind * 256 + row * 16 + idx;
  end
endfunction

// Job number of an entry in column col, or the job count for kind -1
function integer sol_slot;
  input integer col;
  input integer kind;
  input integer row;
  input integer idx;
  integer q;
  integer r;
  integer c;
  integer jc;
  integer want;
  begin
    want = sol_code(kind, row, idx);
    sol_slot = -1;
    q = 0;
    for (r = col + 1; r < BZ_NUSR; r = r + 1) begin
      if (want == sol_code(BZ_SOL_KIND_P, r, col + 1)) sol_slot = q;
      q = q + 1;
    end
    if (col + 1 < BZ_NUSR) begin
      for (c = 0; c < BZ_SOL_NRHS; c = c + 1) begin
        if (c < col || c == BZ_SOL_RHS_R) begin
          if (want == sol_code(BZ_SOL_KIND_X, col + 1, c)) sol_slot = q;
          q = q + 1;
        end
      end
    end
    for (jc = col + 2; jc < BZ_NUSR; jc = jc + 1) begin
      for (r = jc; r < BZ_NUSR; r = r + 1) begin
        if (want == sol_code(BZ_SOL_KIND_P, r, jc)) sol_slot = q;
        q = q + 1;
      end
    end
    for (r = col + 2; r < BZ_NUSR; r = r + 1) begin
      for (c = 0; c < BZ_SOL_NRHS; c = c + 1) begin
        if (c < col || c == BZ_SOL_RHS_R) begin
          if (want == sol_code(BZ_SOL_KIND_X, r, c)) sol_slot = q;
          q = q + 1;
        end
      end
    end
    if (kind < 0) sol_slot = q;
  end
endfunction

function integer sol_ncm;
  input integer col;
  integer jobs;
  integer crit;
  begin
    jobs = sol_slot(col, -1, 0, 0);
    crit = (BZ_SOL_NCRIT + BZ_SOL_SLACK) / (BZ_SOL_SLACK + 1);
    if (jobs == 0) sol_ncm = 0;
    else if (jobs <= 4 * crit) sol_ncm = crit;
    else sol_ncm = (jobs + 3) / 4;
  end
endfunction

// Entry code of job q of column col, or -1
function integer sol_job;
  input integer col;
  input integer q;
  integer r;
  integer c;
  integer jc;
  begin
    sol_job = -1;
    for (r = 0; r < BZ_NUSR; r = r + 1) begin
      for (jc = 0; jc < BZ_NUSR; jc = jc + 1) begin
        if (sol_slot(col, BZ_SOL_KIND_P, r, jc) == q && q >= 0) sol_job = sol_code(BZ_SOL_KIND_P, r, jc);
      end
      for (c = 0; c < BZ_SOL_NRHS; c = c + 1) begin
        if (sol_slot(col, BZ_SOL_KIND_X, r, c) == q && q >= 0) sol_job = sol_code(BZ_SOL_KIND_X, r, c);
      end
    end
  end
endfunction

// Output offset of an entry from column col, in stages after the column's
// last stage. Critical jobs run in phases up to BZ_SOL_SLACK and leave at
// offset 0, later phases leave late. Entries column col does not update
// leave at offset 0, and col = -1 gives the offsets of the front end.
function integer sol_offset;
  input integer col;
  input integer kind;
  input integer row;
  input integer idx;
  integer q;
  integer ph;
  begin
    if (col < 0) begin
      // r of users 2p and 2p + 1 leaves the front end p stages late
      sol_offset = (kind == BZ_SOL_KIND_X && idx == BZ_SOL_RHS_R) ? row / 2 : 0;
    end else begin
      q = sol_slot(col, kind, row, idx);
      ph = (q < 0) ? 0 : q / sol_ncm(col);
      sol_offset = (ph > BZ_SOL_SLACK) ? ph - BZ_SOL_SLACK : 0;
    end
  end
endfunction

// Output offset of the gamma sum of user c from column col: the products
// a |Mi|^2 of user c run in phase c % 4
function integer sol_t_offset;
  input integer col;
  input integer c;
  begin
    sol_t_offset = (col >= 0 && c < col) ? c % 4 : 0;
  end
endfunction
