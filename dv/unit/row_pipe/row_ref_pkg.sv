package row_ref_pkg;

  import dtau_pkg::*;

  localparam dtau_cfg_t Cfg = CfgBuild;
  localparam int Rows = Cfg.GridRows;
  localparam int Cols = Cfg.GridCols;
  localparam int HaloRows = Cfg.HaloRows;
  localparam int HaloCols = Cfg.HaloCols;
  localparam int CoreRows = Rows - 2 * HaloRows;
  localparam int CoreCols = Cols - 2 * HaloCols;
  localparam int RowKeep = Cfg.RowKeep;
  localparam int EtMax = (1 << Cfg.EtBits) - 1;
  localparam int IsoLimit = (1 << IsoBits) - 1;
  localparam int EgEtLimit = (1 << RawEtBits) - 1;

  typedef dtau_cluster_t [RowKeep-1:0] slots_t;

  typedef struct packed {
    slots_t slots;
    int     seeds;
    int     overflow;
    int     unmerged;
  } row_t;

  typedef enum int {
    Undecided,
    Survivor,
    Suppressed
  } veto_e;

  localparam int VetoPasses = 6;

  // Reference of one grid. A class keeps its methods out of line, where a
  // simulator may otherwise copy and unroll them at every call.
  class row_ref;

    // Grid under test, ET, H/E and fine grain already gated by validity
    int et[Rows][Cols];
    int hoe[Rows][Cols];
    bit fg[Rows][Cols];
    bit valid[Rows][Cols];

    // Veto result of the grid, filled by resolve()
    bit maximum[Rows][Cols];
    veto_e veto[Rows][Cols];
    int owner_row[Rows][Cols];
    int owner_col[Rows][Cols];

    // ---------------------------------------------------------------------------
    // GRID SET-UP
    // ---------------------------------------------------------------------------

    // H/E and fine grain are random everywhere, so that the seed's own are
    // told apart from its neighbours'.
    function void clear_grid();
      for (int r = 0; r < Rows; r++) begin
        for (int c = 0; c < Cols; c++) begin
          et[r][c] = 0;
          hoe[r][c] = $urandom_range((1 << HoeBits) - 1);
          fg[r][c] = 1'($urandom);
          valid[r][c] = 1'b1;
        end
      end
    endfunction

    // Columns are invalidated per link, as the grid does.
    function void invalidate_column(int col);
      for (int r = 0; r < Rows; r++) begin
        et[r][col] = 0;
        hoe[r][col] = 0;
        fg[r][col] = 1'b0;
        valid[r][col] = 1'b0;
      end
    endfunction

    // Fill with ET drawn from 0..max_et, zero with the given percentage.
    function void random_grid(int max_et, int zero_pct);
      for (int r = 0; r < Rows; r++) begin
        for (int c = 0; c < Cols; c++) begin
          valid[r][c] = 1'b1;
          if ($urandom_range(99) < zero_pct) et[r][c] = 0;
          else et[r][c] = $urandom_range(max_et);
          hoe[r][c] = $urandom_range((1 << HoeBits) - 1);
          fg[r][c]  = 1'($urandom);
        end
      end
    endfunction

    function bit is_core(int r, int c);
      return r >= HaloRows && r < Rows - HaloRows && c >= HaloCols && c < Cols - HaloCols;
    endfunction

    // ---------------------------------------------------------------------------
    // LOCAL MAXIMA
    // ---------------------------------------------------------------------------

    function bit is_max(int r, int c);
      int e;
      if (r < 1 || r > Rows - 2 || c < 1 || c > Cols - 2) return 1'b0;
      e = et[r][c];
      if (e <= 0) return 1'b0;
      for (int dr = -1; dr <= 1; dr++) begin
        for (int dc = -1; dc <= 1; dc++) begin
          int n;
          if (dr == 0 && dc == 0) continue;
          n = et[r+dr][c+dc];
          if (dr == -1 || (dr == 0 && dc == -1)) begin
            if (!(e > n)) return 1'b0;
          end else begin
            if (!(e >= n)) return 1'b0;
          end
        end
      end
      return 1'b1;
    endfunction

    // ---------------------------------------------------------------------------
    // VETO AND MERGE
    // ---------------------------------------------------------------------------

    function bit outranks(int r1, int c1, int r2, int c2);
      if (et[r1][c1] != et[r2][c2]) return et[r1][c1] > et[r2][c2];
      if (r1 != r2) return r1 < r2;
      return c1 < c2;
    endfunction

    function bit in_grid(int r, int c);
      return r >= 0 && r < Rows && c >= 0 && c < Cols;
    endfunction

    // Positions of the merge window that lie inside the grid
    function void merge_window(int r, int c, ref int rows[$], ref int cols[$]);
      rows.delete();
      cols.delete();
      for (int dr = -Cfg.MergeRows; dr <= int'(Cfg.MergeRows); dr += 2 * Cfg.MergeRows) begin
        for (int dc = -1; dc <= 1; dc++) begin
          if (in_grid(r + dr, c + dc)) begin
            rows.push_back(r + dr);
            cols.push_back(c + dc);
          end
        end
      end
    endfunction

    // Parallel passes on the states at the start of each pass, then the owner
    // of every suppressed maximum.
    function void resolve();
      veto_e next[Rows][Cols];
      int rows[$];
      int cols[$];
      for (int r = 0; r < Rows; r++) begin
        for (int c = 0; c < Cols; c++) begin
          maximum[r][c] = is_max(r, c);
          veto[r][c] = Undecided;
          owner_row[r][c] = -1;
          owner_col[r][c] = -1;
        end
      end

      for (int pass = 0; pass < VetoPasses; pass++) begin
        next = veto;
        for (int r = 0; r < Rows; r++) begin
          for (int c = 0; c < Cols; c++) begin
            bit higher_survived = 1'b0;
            bit higher_all_suppressed = 1'b1;
            if (!maximum[r][c] || veto[r][c] != Undecided) continue;
            merge_window(r, c, rows, cols);
            foreach (rows[i]) begin
              if (maximum[rows[i]][cols[i]] && outranks(rows[i], cols[i], r, c)) begin
                if (veto[rows[i]][cols[i]] == Survivor) higher_survived = 1'b1;
                if (veto[rows[i]][cols[i]] != Suppressed) higher_all_suppressed = 1'b0;
              end
            end
            if (higher_survived) next[r][c] = Suppressed;
            else if (higher_all_suppressed) next[r][c] = Survivor;
          end
        end
        veto = next;
      end

      for (int r = 0; r < Rows; r++) begin
        for (int c = 0; c < Cols; c++) begin
          if (maximum[r][c] && veto[r][c] == Undecided) veto[r][c] = Survivor;
        end
      end

      for (int r = 0; r < Rows; r++) begin
        for (int c = 0; c < Cols; c++) begin
          if (veto[r][c] != Suppressed) continue;
          merge_window(r, c, rows, cols);
          foreach (rows[i]) begin
            if (veto[rows[i]][cols[i]] == Survivor && (owner_row[r][c] < 0 || outranks(
                    rows[i], cols[i], owner_row[r][c], owner_col[r][c]
                ))) begin
              owner_row[r][c] = rows[i];
              owner_col[r][c] = cols[i];
            end
          end
        end
      end
    endfunction

    function bit is_seed(int thr, int r, int c);
      return is_core(r, c) && maximum[r][c] && veto[r][c] == Survivor && et[r][c] > thr;
    endfunction

    // Suppressed maxima owned by (r, c)
    function int merged_et(int r, int c, output bit merged);
      int sum = 0;
      merged = 1'b0;
      for (int mr = 0; mr < Rows; mr++) begin
        for (int mc = 0; mc < Cols; mc++) begin
          if (veto[mr][mc] == Suppressed && owner_row[mr][mc] == r && owner_col[mr][mc] == c) begin
            sum += et[mr][mc];
            merged = 1'b1;
          end
        end
      end
      return sum;
    endfunction

    function int row_unmerged(int thr, int r);
      int count = 0;
      for (int c = 0; c < Cols; c++) begin
        if (is_core(
                r, c
            ) && veto[r][c] == Suppressed && et[r][c] > thr && !is_seed(
                thr, owner_row[r][c], owner_col[r][c]
            )) begin
          count++;
        end
      end
      return count;
    endfunction

    // ---------------------------------------------------------------------------
    // CLUSTER OF A SEED
    // ---------------------------------------------------------------------------

    function int window_sum(int r, int c);
      int sum = 0;
      for (int dr = -Cfg.IsoHalfRows; dr <= int'(Cfg.IsoHalfRows); dr++) begin
        for (int dc = -Cfg.IsoHalfCols; dc <= int'(Cfg.IsoHalfCols); dc++) begin
          sum += et[r+dr][c+dc];
        end
      end
      return sum;
    endfunction

    function bit window_invalid(int r, int c);
      for (int dr = -Cfg.IsoHalfRows; dr <= int'(Cfg.IsoHalfRows); dr++) begin
        for (int dc = -Cfg.IsoHalfCols; dc <= int'(Cfg.IsoHalfCols); dc++) begin
          if (!valid[r+dr][c+dc]) return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // Neighbour in the order above, below, left, right; the first wins ties.
    function int neighbour(int r, int c, output int nr, output int nc);
      int rows[4] = '{r - 1, r + 1, r, r};
      int cols[4] = '{c, c, c - 1, c + 1};
      int best = 0;
      for (int k = 1; k < 4; k++) begin
        if (et[rows[k]][cols[k]] > et[rows[best]][cols[best]]) best = k;
      end
      nr = rows[best];
      nc = cols[best];
      return best;
    endfunction

    function int core_sum(int r, int c);
      int nr, nc;
      void'(neighbour(r, c, nr, nc));
      return et[r][c] + et[nr][nc];
    endfunction

    function int iso_sum(int r, int c);
      int w = window_sum(r, c);
      return (w > IsoLimit) ? IsoLimit : w - core_sum(r, c);
    endfunction

    function int ieta_bin(int c);
      int ieta = (c < Cols / 2) ? c - Cols / 2 : c - Cols / 2 + 1;
      return ((ieta < 0) ? -ieta : ieta) - 1;
    endfunction

    // ---------------------------------------------------------------------------
    // E/GAMMA CLUSTER OF A SEED
    // ---------------------------------------------------------------------------

    // Neighbour n of the shape, row by row from (r-1, c-1) to (r+1, c+1)
    function void eg_neighbour(int n, output int dr, output int dc);
      int k = (n < 4) ? n : n + 1;
      dr = k / 3 - 1;
      dc = k % 3 - 1;
    endfunction

    function bit eg_included(int eg_thr, int r, int c, int n);
      int dr, dc;
      eg_neighbour(n, dr, dc);
      return et[r+dr][c+dc] > eg_thr;
    endfunction

    // Cluster ET before saturation: the seed, every neighbour above the
    // threshold and the maxima the seed merges
    function int eg_sum(int eg_thr, int r, int c);
      bit merged;
      int sum = et[r][c] + merged_et(r, c, merged);
      for (int n = 0; n < EgShapeBits; n++) begin
        int dr, dc;
        eg_neighbour(n, dr, dc);
        if (eg_included(eg_thr, r, c, n)) sum += et[r+dr][c+dc];
      end
      return sum;
    endfunction

    function void eg_fields(int eg_thr, int r, int c, ref dtau_cluster_t cl);
      int sum = eg_sum(eg_thr, r, c);
      cl.eg_et = RawEtBits'((sum > EgEtLimit) ? EgEtLimit : sum);
      for (int n = 0; n < EgShapeBits; n++) cl.eg_shape[n] = eg_included(eg_thr, r, c, n);
      cl.eg_q_cluster = 1'b0;
      for (int dr = -1; dr <= 1; dr++) begin
        for (int dc = -1; dc <= 1; dc++) begin
          if (!valid[r+dr][c+dc]) cl.eg_q_cluster = 1'b1;
        end
      end
      cl.hoe = HoeBits'(hoe[r][c]);
      cl.fg  = fg[r][c];
    endfunction

    // ---------------------------------------------------------------------------
    // BOTH CLUSTERS OF A SEED
    // ---------------------------------------------------------------------------

    function dtau_cluster_t cluster(int eg_thr, int r, int c);
      dtau_cluster_t cl = '0;
      int nr, nc, dir, merge;
      bit merged;
      dir = neighbour(r, c, nr, nc);
      merge = merged_et(r, c, merged);
      cl.valid = 1'b1;
      cl.raw_et = RawEtBits'(et[r][c] + et[nr][nc] + merge);
      cl.seed_et = 9'(et[r][c]);
      cl.eta = EtaIdxBits'(c - HaloCols);
      cl.phi = PhiIdxBits'(r - HaloRows);
      cl.ieta_bin = 4'(ieta_bin(c));
      cl.shape = {merged, dir >= 2};
      cl.iso = IsoBits'(iso_sum(r, c));
      cl.q_core = !valid[r][c] || !valid[r-1][c] || !valid[r+1][c] || !valid[r][c-1] || !valid[r][c+1];
      cl.q_window = window_invalid(r, c);
      eg_fields(eg_thr, r, c, cl);
      return cl;
    endfunction

    // ---------------------------------------------------------------------------
    // ROW RESULT
    // ---------------------------------------------------------------------------

    // Seeds of grid row r, greatest seed ET first, ties to the lower column.
    // The grid must have been resolved.
    function row_t row_result(int thr, int eg_thr, int r);
      row_t res = '0;
      int cols[$];
      for (int c = HaloCols; c < Cols - HaloCols; c++) begin
        if (is_seed(thr, r, c)) cols.push_back(c);
      end
      for (int i = 0; i < cols.size(); i++) begin
        for (int j = i + 1; j < cols.size(); j++) begin
          if (et[r][cols[j]] > et[r][cols[i]] ||
              (et[r][cols[j]] == et[r][cols[i]] && cols[j] < cols[i])) begin
            int t = cols[i];
            cols[i] = cols[j];
            cols[j] = t;
          end
        end
      end
      res.seeds = cols.size();
      res.overflow = (cols.size() > RowKeep) ? cols.size() - RowKeep : 0;
      res.unmerged = row_unmerged(thr, r);
      for (int k = 0; k < RowKeep && k < cols.size(); k++) begin
        res.slots[k] = cluster(eg_thr, r, cols[k]);
      end
      return res;
    endfunction

  endclass

  function automatic string cluster_str(dtau_cluster_t cl);
    return $sformatf(
        {
          "v%0d raw %0d seed %0d eta %0d phi %0d bin %0d shape %0d iso %0d qc %0d qw %0d, ",
          "eg %0d shape %b hoe %0d fg %0d qc %0d"
        },
        cl.valid,
        cl.raw_et,
        cl.seed_et,
        cl.eta,
        cl.phi,
        cl.ieta_bin,
        cl.shape,
        cl.iso,
        cl.q_core,
        cl.q_window,
        cl.eg_et,
        cl.eg_shape,
        cl.hoe,
        cl.fg,
        cl.eg_q_cluster
    );
  endfunction

endpackage
