// Two-tower cluster core plus merged maxima for every core column of one row.
module dtau_clusterer #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    localparam int unsigned CoreCols = dtau_pkg::core_cols(Cfg)
) (
    input logic clk_i,
    // Assertions use the reset in their disable clause, which lint takes for a
    // synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic [dtau_pkg::PhiIdxBits-1:0] phi_i,
    input logic [CoreCols-1:0][Cfg.EtBits-1:0] et_above_i,
    input logic [CoreCols+1:0][Cfg.EtBits-1:0] et_centre_i,  // one halo column each side
    input logic [CoreCols-1:0][Cfg.EtBits-1:0] et_below_i,
    input logic [CoreCols-1:0] valid_above_i,
    input logic [CoreCols+1:0] valid_centre_i,
    input logic [CoreCols-1:0] valid_below_i,
    input logic [CoreCols-1:0][dtau_pkg::RawEtBits-1:0] merge_et_i,  // ET of the maxima merged in
    input logic [CoreCols-1:0] merged_i,
    output logic [CoreCols-1:0][dtau_pkg::RawEtBits-1:0] merge_et_o,  // stage 1
    output dtau_pkg::dtau_cluster_t [CoreCols-1:0] clus_o,  // stage 2
    output logic [CoreCols-1:0][Cfg.EtBits:0] core_et_o  // stage 2
);

  localparam int unsigned EtBits = Cfg.EtBits;
  localparam int unsigned HalfCols = Cfg.GridCols / 2;

  typedef enum logic [1:0] {
    NbAbove = 2'd0,
    NbBelow = 2'd1,
    NbLeft  = 2'd2,
    NbRight = 2'd3
  } neighbour_e;

  // ---------------------------------------------------------------------------
  // STAGE 1: NEIGHBOUR SELECT
  // ---------------------------------------------------------------------------

  logic [CoreCols-1:0][EtBits-1:0] nb_et;
  neighbour_e [CoreCols-1:0] nb_dir;

  // Pairwise tournament in the order above, below, left, right. A later
  // candidate wins only when strictly greater, so the first one wins ties.
  always_comb begin
    for (int unsigned i = 0; i < CoreCols; i++) begin
      logic [EtBits-1:0] phi_et;
      logic [EtBits-1:0] eta_et;
      neighbour_e phi_dir;
      neighbour_e eta_dir;

      if (et_below_i[i] > et_above_i[i]) begin
        phi_et  = et_below_i[i];
        phi_dir = NbBelow;
      end else begin
        phi_et  = et_above_i[i];
        phi_dir = NbAbove;
      end

      if (et_centre_i[i+2] > et_centre_i[i]) begin
        eta_et  = et_centre_i[i+2];
        eta_dir = NbRight;
      end else begin
        eta_et  = et_centre_i[i];
        eta_dir = NbLeft;
      end

      if (eta_et > phi_et) begin
        nb_et[i]  = eta_et;
        nb_dir[i] = eta_dir;
      end else begin
        nb_et[i]  = phi_et;
        nb_dir[i] = phi_dir;
      end

    end
  end

  logic [CoreCols-1:0][EtBits-1:0] seed_et_q;
  logic [CoreCols-1:0][EtBits-1:0] nb_et_q;
  neighbour_e [CoreCols-1:0] nb_dir_q;
  logic [CoreCols-1:0] q_core_q;
  logic [dtau_pkg::PhiIdxBits-1:0] phi_q;
  logic [CoreCols-1:0][dtau_pkg::RawEtBits-1:0] merge_et_q;
  logic [CoreCols-1:0] merged_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seed_et_q  <= '0;
      q_core_q   <= '0;
      nb_et_q    <= '0;
      nb_dir_q   <= {CoreCols{NbAbove}};
      phi_q      <= '0;
      merge_et_q <= '0;
      merged_q   <= '0;
    end else begin
      for (int unsigned i = 0; i < CoreCols; i++) begin
        seed_et_q[i] <= et_centre_i[i+1];
        q_core_q[i]  <= !valid_centre_i[i+1] || !valid_above_i[i] || !valid_below_i[i]
            || !valid_centre_i[i] || !valid_centre_i[i+2];
      end
      nb_et_q  <= nb_et;
      nb_dir_q <= nb_dir;
      phi_q    <= phi_i;
      merge_et_q <= merge_et_i;
      merged_q <= merged_i;
    end
  end

  assign merge_et_o = merge_et_q;

  // ---------------------------------------------------------------------------
  // STAGE 2: CORE SUM AND CLUSTER FIELDS
  // ---------------------------------------------------------------------------

  dtau_pkg::dtau_cluster_t [CoreCols-1:0] clus;
  logic [CoreCols-1:0][EtBits:0] core_et;

  // Valid, isolation and window quality are filled in after the pre-sort.
  always_comb begin
    for (int unsigned i = 0; i < CoreCols; i++) begin
      core_et[i]       = (EtBits + 1)'(seed_et_q[i]) + (EtBits + 1)'(nb_et_q[i]);
      clus[i]          = '0;
      clus[i].raw_et   = dtau_pkg::RawEtBits'(core_et[i]) + merge_et_q[i];
      clus[i].seed_et  = 9'(seed_et_q[i]);
      clus[i].eta      = dtau_pkg::EtaIdxBits'(i);
      clus[i].phi      = phi_q;
      clus[i].ieta_bin = 4'(dtau_pkg::ieta_bin(Cfg, Cfg.HaloCols + i));
      clus[i].shape[1] = merged_q[i];
      clus[i].shape[0] = (nb_dir_q[i] == NbLeft) || (nb_dir_q[i] == NbRight);
      clus[i].q_core   = q_core_q[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clus_o    <= '0;
      core_et_o <= '0;
    end else begin
      clus_o    <= clus;
      core_et_o <= core_et;
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------

  for (genvar i = 0; i < CoreCols; i++) begin : g_assert
    // Every maximum has ET above zero, so a merge always raises the raw ET.
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        clus_o[i].shape[1] == (clus_o[i].raw_et != dtau_pkg::RawEtBits'(core_et_o[i])))
    else $error("column %0d has a merged flag that does not match its raw ET", i);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        clus_o[i].raw_et >= dtau_pkg::RawEtBits'(core_et_o[i]))
    else $error("column %0d has a raw ET below its core sum", i);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        clus_o[i].ieta_bin < 4'(HalfCols - Cfg.HaloCols))
    else $error("column %0d has an |ieta| bin outside the core", i);
  end

endmodule
