// Storage faults that no register can inject, and the watch on the losses they cause
module rhm_tb_fault
  import rhm_cfg_pkg::*;
  import rhm_pkg::*;
  import rhm_tb_pkg::*;
  import rhm_model_dpi::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic obs_valid_i,
  input obs_t obs_i
);

  // Loss reports of the block, while a test watches them. Each report is told
  // to the reference model in its own cycle, sampled at the falling edge so
  // that the model enters fail-safe mode ahead of the monitor that gives it
  // the commands of that cycle. The model takes the report's cycle from
  // rhm_model_set_cycle, and from it the ACTs of the two cycles before, which
  // the block counts after its drop of the seen state. A cause outside
  // expected fails.
  bit watch = 1'b0;
  loss_vec_t expected = '0;
  longint unsigned losses[NUM_LOSS];
  longint unsigned loss_cycles = 0;
  longint unsigned last_act = 0;
  longint unsigned close_acts = 0;
  bit check_level = 1'b0;
  longint unsigned ptr_timeout_losses = 0;

  localparam int unsigned REPORTS_SHOWN = 10;

  initial foreach (losses[l]) losses[l] = 0;

  always @(negedge clk_i) begin
    loss_vec_t loss;
    loss = rhm_tb.u_dut.loss_all;
    if (obs_valid_i && obs_i.cmd == CMD_ACT) last_act = cycle;

    // The fail-safe level rises in the cycle after a loss report
    if (check_level && rst_ni && !rhm_tb.u_dut.epoch.failsafe) begin
      fail("fail-safe level low in the cycle after a loss report");
    end
    check_level = 1'b0;

    // A pointer line whose two copies both timed out at the front end is lost
    // by the rules of the quarantine, in any test, so the model follows it
    if (rst_ni && loss[LOSS_PTR] && !(watch && expected[LOSS_PTR]) &&
        rhm_tb.u_meta.ptr_pair_timeouts > ptr_timeout_losses &&
        cycle <= rhm_tb.u_meta.ptr_pair_timeout_at + 64) begin
      ptr_timeout_losses++;
      check_level = 1'b1;
      rhm_model_set_cycle(longint'(cycle));
      rhm_model_failsafe(LOSS_PTR);
      $display("%s: pointer line lost to time-outs of both copies in cycle %0d, fail-safe mode in the model",
               rhm_tb.TEST, cycle);
      loss[LOSS_PTR] = 1'b0;
    end

    if (watch && rst_ni && loss != '0) begin
      loss_cycles++;
      check_level = 1'b1;
      rhm_model_set_cycle(longint'(cycle));
      for (int l = 0; l < NUM_LOSS; l++) begin
        if (!loss[l]) continue;
        losses[l]++;
        if (!expected[l]) fail($sformatf("loss of cause %0d reported, not expected", l));
        rhm_model_failsafe(l);
      end
      if (loss_cycles <= REPORTS_SHOWN) begin
        $display("%s: losses %b reported in cycle %0d, fail-safe mode in the model",
                 rhm_tb.TEST, loss, cycle);
      end

      // ACTs close to a report, which the tests print
      if (cycle - last_act <= 3) close_acts++;
    end
  end

  // One bit of a bank's word in the mitigation queue's slot RAM of a rank. The
  // flip stays until the block next writes that word.
  task automatic flip_mitq_slot_bit(input int unsigned rank, input int unsigned bank_in_rank,
                                    input int unsigned bit_index);
    int unsigned bank;
    bank = rank * BANKS_PER_RANK + bank_in_rank;
    rhm_model_slot_fault(int'(rank), int'(bg_of_bank(bank)), int'(ba_of_bank(bank)));
    if (rank == 0) begin
      rhm_tb.u_dut.u_mitq.u_slots.g_rank[0].u_fields.gen_array.mem_q[bank_in_rank][bit_index] =
          ~rhm_tb.u_dut.u_mitq.u_slots.g_rank[0].u_fields.gen_array.mem_q[bank_in_rank][bit_index];
    end else begin
      rhm_tb.u_dut.u_mitq.u_slots.g_rank[1].u_fields.gen_array.mem_q[bank_in_rank][bit_index] =
          ~rhm_tb.u_dut.u_mitq.u_slots.g_rank[1].u_fields.gen_array.mem_q[bank_in_rank][bit_index];
    end
  endtask

endmodule
