// Cover points of the PRBS checker, bound into every checker.
module dtau_cover_prbs (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        test_i,
    input logic                        examine_i,     // word examined under test
    input dtau_pkg::dtau_prbs_state_e  state_i,
    input dtau_pkg::dtau_prbs_state_e  state_next_i,
    input logic                        loaded_i,
    input logic                        loss_i,
    input logic                        clear_i,
    input logic                        add_i,         // count enable of the add stage
    input logic                        in_flight_i,   // a word of this cycle or the last to count
    input dtau_pkg::dtau_prbs_status_t status_i
);

  import dtau_pkg::*;

  // WORDS IN EACH STATE
  c_off_word :
  cover property (@(posedge clk_i) disable iff (!rst_ni) !test_i && state_i == PrbsOff);

  c_search_unloaded_word :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      examine_i && state_i == PrbsSearch && !loaded_i);

  c_search_loaded_word :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      examine_i && state_i == PrbsSearch && loaded_i);

  c_locked_word :
  cover property (@(posedge clk_i) disable iff (!rst_ni) examine_i && state_i == PrbsLocked);

  // TRANSITIONS
  c_off_to_search :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      state_i == PrbsOff && state_next_i == PrbsSearch);

  c_search_to_locked :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      state_i == PrbsSearch && state_next_i == PrbsLocked);

  c_locked_to_search :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      state_i == PrbsLocked && state_next_i == PrbsSearch);

  c_search_to_off :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      state_i == PrbsSearch && state_next_i == PrbsOff);

  c_locked_to_off :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      state_i == PrbsLocked && state_next_i == PrbsOff);

  // CLEAR
  c_clear_meets_add :
  cover property (@(posedge clk_i) disable iff (!rst_ni) clear_i && add_i);

  c_clear_drops_words :
  cover property (@(posedge clk_i) disable iff (!rst_ni) clear_i && in_flight_i);

  c_clear_meets_loss :
  cover property (@(posedge clk_i) disable iff (!rst_ni) clear_i && loss_i);

  // SATURATION
  c_errors_saturated :
  cover property (@(posedge clk_i) disable iff (!rst_ni) add_i && &status_i.errors);

  c_words_saturated :
  cover property (@(posedge clk_i) disable iff (!rst_ni) add_i && &status_i.words);

  c_losses_saturated :
  cover property (@(posedge clk_i) disable iff (!rst_ni) loss_i && &status_i.losses);

endmodule
