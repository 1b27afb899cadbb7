// Row-count model of the RCC: per row and epoch, the history of its estimate

package tb_rhm_rcc_pkg;

  import rhm_cfg_pkg::*;

  typedef enum int {
    H_NONE,
    H_INIT,
    H_INC,
    H_DEC,
    H_LOSS
  } hist_kind_e;

  // One step of a row's history and the estimates it allows
  class tb_step;
    hist_kind_e kind;
    int amount;
    bit failed_read;
    int merge_mode = -1;
    bit needs_event;
    int true_count;
    int extra[$];
    int vals[$];
    longint cycle;
  endclass

  class tb_row;
    tb_step steps[$];
    int pos[$];
    int last_count = -1;
    bit has_event;
    bit unresolved;
    int events;
  endclass

  function automatic bit in_list(ref int list[$], input int value);
    foreach (list[i]) if (list[i] == value) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void add_unique(ref int list[$], input int value);
    if (!in_list(list, value)) list.push_back(value);
  endfunction

  function automatic int sat_add(int value, int amount);
    return (value + amount > COUNT_MAX) ? COUNT_MAX : value + amount;
  endfunction

  function automatic int sat_sub(int value, int amount);
    return (value < amount) ? 0 : value - amount;
  endfunction

  function automatic string list_text(ref int list[$]);
    string text;
    text = "{";
    foreach (list[i]) text = {text, (i == 0) ? "" : ",", $sformatf("%0d", list[i])};
    return {text, "}"};
  endfunction

  // Estimates after a step, from the estimates prior it
  function automatic void step_apply(tb_step step, ref int prior[$]);
    step.vals.delete();
    case (step.kind)
      H_NONE:  ;
      H_INIT:  add_unique(step.vals, step.amount);
      H_INC:   foreach (prior[i]) add_unique(step.vals, sat_add(prior[i], 1));
      H_DEC:   foreach (prior[i]) add_unique(step.vals, sat_sub(prior[i], step.amount));
      H_LOSS:  foreach (prior[i]) add_unique(step.vals, prior[i]);
      default: ;
    endcase
    foreach (step.extra[i]) add_unique(step.vals, step.extra[i]);
  endfunction

  function automatic void recompute(tb_row row, int from);
    for (int k = from + 1; k < row.steps.size(); k++) begin
      step_apply(row.steps[k], row.steps[k-1].vals);
    end
  endfunction

  function automatic string history_text(tb_row row);
    string text;
    string names[5] = '{"none", "init", "inc", "dec", "loss"};
    text = $sformatf("positions %s, history:", list_text(row.pos));
    foreach (row.steps[k]) begin
      text = {
        text,
        $sformatf(
            " [%0d %s%0s @%0d %s t%0d]",
            k,
            names[row.steps[k].kind],
            (row.steps[k].kind inside {H_INIT, H_DEC}) ? $sformatf(
                "(%0d)", row.steps[k].amount
            ) : "",
            row.steps[k].cycle,
            list_text(
                row.steps[k].vals
            ),
            row.steps[k].true_count
        )
      };
    end
    return text;
  endfunction

  function automatic tb_row new_row(longint cycle);
    tb_row  row;
    tb_step step;
    row = new();
    step = new();
    step.kind = H_NONE;
    step.cycle = cycle;
    row.steps.push_back(step);
    row.pos.push_back(0);
    return row;
  endfunction

  function automatic void push_step(tb_row row, hist_kind_e kind, int amount, bit needs_event,
                                    int true_count, longint cycle);
    tb_step step;
    step = new();
    step.kind = kind;
    step.amount = amount;
    step.needs_event = needs_event;
    step.true_count = true_count;
    step.cycle = cycle;
    step_apply(step, row.steps[row.steps.size()-1].vals);
    row.steps.push_back(step);
  endfunction

  function automatic int last_true(tb_row row);
    return row.steps[row.steps.size()-1].true_count;
  endfunction

  // A count event: every step after the earliest possible position whose
  // estimates allow the count, made at least min_latency cycles ago. Each event
  // covers a longer prefix than the one before. An empty result is a failure.
  function automatic string match_event(tb_row row, int count, longint now, int min_latency);
    int next[$];
    int first;
    bit above_true;
    first = row.pos.min() [0];
    for (int k = first + 1; k < row.steps.size(); k++) begin
      if (row.steps[k].kind != H_LOSS && row.steps[k].cycle > now - min_latency) break;
      if (in_list(row.steps[k].vals, count)) next.push_back(k);
    end
    if (next.size() == 0)
      return $sformatf("count %0d allowed by no step; %s", count, history_text(row));
    above_true = 1'b0;
    foreach (next[i]) begin
      int true_count;
      true_count = row.steps[next[i]].true_count > COUNT_MAX ? COUNT_MAX : row.steps[next[i]].true_count;
      if (count >= true_count) above_true = 1'b1;
    end
    if (!above_true)
      return $sformatf("count %0d below the true count; %s", count, history_text(row));
    row.pos = next;
    row.last_count = count;
    row.has_event = 1'b1;
    row.events++;
    if (next.size() == 1) begin
      row.steps[next[0]].vals.delete();
      row.steps[next[0]].vals.push_back(count);
      row.steps[next[0]].extra.delete();
      recompute(row, next[0]);
      // Steps prior the only position are settled
      if (next[0] > 0) begin
        row.steps  = row.steps[next[0]:$];
        row.pos[0] = 0;
      end
    end
    return "";
  endfunction

  // End of test: the last event covers every increment and the final estimate
  function automatic string settled_check(tb_row row);
    int last;
    last = row.steps.size() - 1;
    foreach (row.pos[i]) begin
      bit later_op;
      later_op = 1'b0;
      for (int k = row.pos[i] + 1; k <= last; k++) if (row.steps[k].needs_event) later_op = 1'b1;
      if (later_op) continue;
      if (!row.has_event) return "";
      if (in_list(row.steps[last].vals, row.last_count)) return "";
    end
    return $sformatf(
        "no event covers the last steps (last count %0d); %s", row.last_count, history_text(row)
    );
  endfunction

  // The single final estimate, or -1 when the history allows several
  function automatic int final_value(tb_row row);
    tb_step step;
    step = row.steps[row.steps.size()-1];
    return (step.vals.size() == 1) ? step.vals[0] : -1;
  endfunction

endpackage
