// Cover points of the coincidence stage
module mfb_coin_plan_cover (
    clk,
    rst_n,
    regs_coin_mode,
    regs_coin_drain,
    coin_lst_valid,
    coin_lst_ready,
    coin_lst_first,
    coin_trg_valid,
    coin_trg_veto,
    judge_end,
    judge_partial,
    lists_waiting,
    keys_expired
);

  input logic clk;
  input logic rst_n;
  input logic [1:0] regs_coin_mode;
  input logic regs_coin_drain;
  input logic coin_lst_valid;
  input logic coin_lst_ready;
  input logic coin_lst_first;
  input logic coin_trg_valid;
  input logic coin_trg_veto;
  input logic judge_end;
  input logic judge_partial;
  input logic lists_waiting;
  input logic keys_expired;

  default clocking cb @(posedge clk);
  endclocking

  wire header_out = coin_lst_valid && coin_lst_ready && coin_lst_first;

  // Lists written in each mode
  c_list_mode_off : cover property (disable iff (!rst_n) header_out && regs_coin_mode == 2'd0);
  c_list_mode_flag : cover property (disable iff (!rst_n) header_out && regs_coin_mode == 2'd1);
  c_list_mode_drop : cover property (disable iff (!rst_n) header_out && regs_coin_mode == 2'd2);

  // Veto, judgements out of the rule and key expiry
  c_trigger_vetoed : cover property (disable iff (!rst_n) coin_trg_valid && coin_trg_veto);
  c_judge_forced : cover property (disable iff (!rst_n) judge_end && judge_partial && !regs_coin_drain);
  c_drain_waiting : cover property (disable iff (!rst_n) regs_coin_drain && lists_waiting && judge_end);
  c_key_expired : cover property (disable iff (!rst_n) keys_expired);

endmodule
