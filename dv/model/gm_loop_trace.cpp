#include <deque>

#include "gm_loop_model.h"
#include "gm_refmodel.h"
#include "gm_rv.h"
#include "gm_trace.h"

namespace gm {

LoopTraceResult run_loop_trace(const std::vector<Step> &steps, bool no_bypass, bool partitioned, unsigned delay,
                               unsigned warmup) {
  LoopTraceResult result;
  std::vector<ArchBlock> blocks = partition(steps, no_bypass, result.error);
  if (!result.error.empty()) return result;
  LoopModel model;
  model.reset();
  std::deque<LoopRecord> queue;

  for (const ArchBlock &block : blocks) {
    if (!block.instructions) continue;
    result.blocks++;

    // decode information and resolved directions of the block's slots
    uint64_t dinfo = 0;
    unsigned ctis = 0;
    bool actual[2] = {false, false};
    bool backward[2] = {false, false};
    uint64_t branch_pc[2] = {0, 0};
    bool resolved[2] = {false, false};
    unsigned owner = 0;
    size_t index = block.first_step;
    for (unsigned n = 0; n < block.instructions; index++) {
      const Step &step = steps[index];
      if (step.trap) continue;
      n++;
      owner = step.mode.priv << 4;
      Insn insn = decode(step.bits);
      if (!is_cti(insn.cti)) continue;
      ctis++;
      unsigned slot = (!no_bypass && ctis == 1 && insn.cti == Cti::cond) ? 0 : 1;
      unsigned offset = unsigned((step.pc + insn.length - 2 - block.start) / 2);
      unsigned type = insn.cti == Cti::cond ? 0 : 1;
      dinfo |= uint64_t(0x80 | (type << 4) | offset) << (8 * slot);
      uint64_t next = index + 1 < steps.size() ? steps[index + 1].pc : step.pc + insn.length;
      actual[slot] = next != step.pc + insn.length;
      backward[slot] = insn.cti == Cti::cond && insn.offset < 0;
      branch_pc[slot] = step.pc;
      resolved[slot] = insn.cti == Cti::cond;
    }

    LoopLookup lookup = model.lookup(block.start, true, dinfo, true, partitioned, owner);
    bool predicted[2] = {false, false};
    bool cbp[2] = {false, false};
    bool reach[2] = {false, false};
    for (unsigned s = 0; s < 2; s++) {
      const LoopSlot &slot = lookup.slot[s];
      if (!slot.conditional) continue;
      cbp[s] = slot.hit ? slot.continue_taken : backward[s];
      predicted[s] = slot.hit && slot.override_used ? slot.direction : cbp[s];
      result.overrides += slot.hit && slot.override_used;
    }
    reach[0] = lookup.slot[0].conditional;
    reach[1] = lookup.slot[1].conditional && !(reach[0] && predicted[0]);
    LoopModel shadow = model;
    model.advance(lookup, reach, predicted);
    std::vector<unsigned> snapshot = model.counts();

    // the counts the resolved path gives, against which every repair is checked
    bool resolved_reach[2] = {lookup.slot[0].conditional, lookup.slot[1].conditional && !actual[0]};
    shadow.advance(lookup, resolved_reach, actual);

    // each wrong slot, in order, redirects after a few wrong-path stands of the block
    bool gone[2] = {false, false};
    bool path[2] = {predicted[0], predicted[1]};
    bool repaired = false;
    for (unsigned s = 0; s < 2; s++) {
      if (!lookup.slot[s].conditional || !resolved[s] || path[s] == actual[s]) continue;
      if (s == 1 && actual[0]) continue;
      for (unsigned wrong = 0; wrong < 3; wrong++) {
        LoopLookup again = model.lookup(block.start, true, dinfo, true, partitioned, owner);
        bool again_taken[2], again_reach[2];
        for (unsigned t = 0; t < 2; t++) {
          const LoopSlot &slot = again.slot[t];
          again_taken[t] = slot.hit && slot.override_used ? slot.direction : slot.hit ? slot.continue_taken : backward[t];
        }
        again_reach[0] = again.slot[0].conditional;
        again_reach[1] = again.slot[1].conditional && !again_taken[0];
        model.advance(again, again_reach, again_taken);
      }
      model.load(snapshot);
      LoopFix fix = LoopModel::redirect_fix(lookup, predicted, gone, false, lookup.slot[s].offset, actual[s]);
      model.correct(lookup, fix, partitioned);
      for (unsigned t = 0; t < 2; t++)
        if (fix.reach[t]) path[t] = fix.taken[t];
      repaired = true;
      if (actual[s]) break;
    }
    if (repaired) {
      result.repairs++;
      result.repair_differences += model.counts() != shadow.counts();
    }

    for (unsigned s = 0; s < 2; s++) {
      if (!resolved[s] || !backward[s]) continue;
      bool exit = !actual[s];
      if (exit) result.exits[branch_pc[s]]++;
      if (predicted[s] != actual[s] && result.exits[branch_pc[s]] > warmup) result.late_wrong[branch_pc[s]]++;
    }

    LoopRecord record;
    record.pc = block.start;
    record.owner = owner;
    for (unsigned s = 0; s < 2; s++) {
      const LoopSlot &slot = lookup.slot[s];
      record.conditional[s] = slot.conditional;
      record.offset[s] = slot.offset;
      record.resolved[s] = resolved[s];
      record.taken[s] = actual[s];
      record.predicted[s] = predicted[s];
      record.cbp_taken[s] = cbp[s];
      record.hit[s] = slot.hit;
      record.override_used[s] = slot.hit && slot.override_used;
      record.way[s] = slot.way;
      record.lookup_offset[s] = slot.offset;
      record.allocation[s] = slot.allocation;
      record.count[s] = slot.count;
    }
    queue.push_back(record);
    while (queue.size() > delay) {
      LoopTraining training = model.train(queue.front(), true, partitioned);
      result.allocations += training.allocated;
      result.stale += training.stale_entry[0] + training.stale_entry[1];
      result.aged += training.aged;
      queue.pop_front();
    }
  }
  return result;
}

}  // namespace gm
