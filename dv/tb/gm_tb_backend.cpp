#include <algorithm>
#include <cstdarg>
#include <cstdio>
#include <string>
#include <vector>

#include "gm_tb.h"

namespace gm {

void Testbench::drive() {
  dut_->gm_ifu_reset_pc = steps_.front().pc;
  dut_->gm_ifu_dec_ready = random_.chance(1000 - options_.stall) ? 1 : 0;
  dut_->gm_ifu_ar_ready = l2_->ar_ready();
  dut_->gm_ifu_ptw_req_ready = walker_->req_ready();

  const Beat &beat = l2_->drive(cycle_);
  dut_->gm_ifu_r_valid = beat.valid;
  dut_->gm_ifu_r_id = beat.id;
  dut_->gm_ifu_r_resp = beat.resp;
  dut_->gm_ifu_r_last = beat.last;
  dut_->gm_ifu_r_user = beat.user;
  for (unsigned byte = 0; byte < 32; byte++) set_bits(dut_->gm_ifu_r_data, 8 * byte, 8, beat.data[byte]);

  WalkResponse walk = walker_->respond(cycle_);
  dut_->gm_ifu_ptw_resp_valid = walk.valid;
  dut_->gm_ifu_ptw_resp_ppn = walk.ppn;
  dut_->gm_ifu_ptw_resp_level = walk.level;
  dut_->gm_ifu_ptw_resp_perm = walk.perm;
  dut_->gm_ifu_ptw_resp_page_fault = walk.page_fault;
  dut_->gm_ifu_ptw_resp_access_fault = walk.access_fault;

  dut_->gm_ifu_res_valid = 0;
  dut_->gm_ifu_cmt_valid = 0;
  dut_->gm_ifu_ser_valid = 0;
  holds_->drive_reset();
  if (request_.active && cycle_ > request_.presented + 12) {
    fail("redirect presented in cycle " + std::to_string(request_.presented) + " (" + request_.label + ", entry " +
         std::to_string(request_.ftq_idx) + ") was not applied");
    request_ = Request();
  }
  if (cycle_ >= reset_release_) {
    directed_drive_early();
    if (finding_rows()) finding_drive();
    drive_commit();
    drive_serialize();
    if (full_) full_->drive_early();
    drive_resolve();
    if (full_) full_->drive_late();
    directed_drive_late();
    schedule_changes();
  }
  tpf_->drive();
  drive_apb();
}

void Testbench::schedule_changes() {
  if (trace_done_ || discarding_ || ser_.active || request_.active) return;

  directed_refetch();
  if (discarding_) return;
  if (refetch_mispredicted_pending_) {
    refetch_mispredicted_pending_ = false;
    for (size_t i = 0; i < records_.size(); i++) {
      if (records_[i].step != refetch_mispredicted_step_) continue;
      if (refetch_record(i, "refetch-mispredicted")) {
        refetches_after_mispredict_++;
        return;
      }
      break;
    }
  }

  if (options_.refetch && random_.chance(options_.refetch)) {
    refetch_now();
    return;
  }

  if (options_.apb_changes && !want_synthetic_ser_ && apb_queue_.empty() && random_.chance(options_.apb_changes)) {
    uint32_t ctrl = ctrl_pending_;
    unsigned choice = random_.range(0, 3);
    // only changes that clear the stack: a new context or a stack flush
    if (options_.stack_clears) choice = random_.range(2, 3);
    if (choice == 0) {
      // bit 10 is LP_EN, drawn in place of a seventh table bit
      unsigned bit = random_.range(0, options_.lp_changes ? 7 : 6);
      ctrl ^= 1u << (bit == 7 ? 10 : bit);
    }
    if (choice == 1 && options_.policy_changes) ctrl ^= kCtrlPolicy;
    if (options_.partition || options_.fresh_owner || options_.owners) ctrl |= kCtrlPartition;
    if (options_.fresh_owner) {
      if (fresh_context_ >= 15) return;
      choice = 2;
      ctrl = ctrl_pending_ | (1u << 9);
    }
    ApbAccess write;
    write.write = true;
    write.address = kRegCtrl;
    write.data = ctrl;
    apb_queue_.push_back(write);
    ctrl_pending_ = ctrl;
    if (choice == 2) {
      write.address = kRegContext;
      write.data = options_.fresh_owner ? ++fresh_context_ : random_.range(0, 15);
      if (options_.stack_clears) write.data = (context_pending_ + random_.range(1, 15)) & 15;
      if (options_.owners) {
        static const unsigned privileges[kOwners] = {3, 1, 0, 0};
        static const unsigned contexts[kOwners] = {0, 5, 5, 10};
        unsigned pick = random_.range(0, kOwners - 1);
        // owners not yet chosen go first, so that a few switches still reach all four
        while (owners_picked_.size() < kOwners && owners_picked_.count(pick)) pick = (pick + 1) % kOwners;
        owners_picked_.insert(pick);
        owner_priv_ = privileges[pick];
        write.data = contexts[pick];
      }
      context_pending_ = write.data;
      apb_queue_.push_back(write);
    }
    if (choice == 3) {
      write.address = kRegFlush;
      write.data = options_.stack_clears ? kFlushRas : random_.range(1, options_.lp_changes ? 0x3ff : 0x1ff);
      flush_pending_ |= write.data;
      apb_queue_.push_back(write);
    }
    note("mode change queued: ctrl %03x, context %u, flushes %03x", ctrl_pending_, context_pending_, flush_pending_);
    ApbAccess status;
    status.address = kRegStatus;
    // a serializing commit of the program may apply the change before the read, so the
    // expectation is taken when the read completes
    status.expect_kind = ApbAccess::change_pending;
    status.what = "STATUS.CHANGE_PENDING after a pending write";
    apb_queue_.push_back(status);
    want_synthetic_ser_ = true;
  }
}

void Testbench::drive_apb() {
  if (cycle_ < reset_release_) return;
  dut_->gm_ifu_pstrb = 0xf;
  dut_->gm_ifu_pprot = 0;
  if (!apb_busy_) {
    if (apb_queue_.empty()) {
      dut_->gm_ifu_psel = 0;
      dut_->gm_ifu_penable = 0;
      return;
    }
    apb_current_ = apb_queue_.front();
    apb_queue_.pop_front();
    // a FLUSH write queued while this read is on the bus reaches the block after it
    if (apb_current_.expect_kind == ApbAccess::flush_pending) {
      apb_current_.expect = flush_pending_;
      apb_current_.expect_kind = ApbAccess::fixed;
    }
    apb_busy_ = true;
    apb_access_phase_ = false;
  }
  dut_->gm_ifu_psel = 1;
  dut_->gm_ifu_penable = apb_access_phase_;
  dut_->gm_ifu_pwrite = apb_current_.write;
  dut_->gm_ifu_paddr = apb_current_.address;
  dut_->gm_ifu_pwdata = apb_current_.data;
}

void Testbench::drive_commit() {
  unsigned lane = 0;
  if (options_.verbose && !blocks_.empty() && cycle_ % 500 == 0)
    note("oldest block entry %u: %u instructions, complete %d, released %d, unresolved %u", blocks_.front().ftq_idx,
         blocks_.front().count, blocks_.front().complete, blocks_.front().released, blocks_.front().unresolved);
  while (lane < 2 && !blocks_.empty()) {
    BackBlock &block = blocks_.front();
    if (block.released) break;
    if (!block.complete || block.unresolved || block.due > cycle_) break;
    if (options_.commit_hold && cycle_ % 1500 < options_.commit_hold) break;
    if (hold_commits_) break;
    if (hold_block_ && block.id == hold_block_) break;
    if (commit_limit_ == 0) break;
    commit_front(lane);
    lane++;
  }
}

// the oldest block goes out on the lane
void Testbench::commit_front(unsigned lane) {
  BackBlock &block = blocks_.front();
  if (commit_limit_ > 0) commit_limit_--;
  set_bits(dut_->gm_ifu_cmt_ftq_idx, lane * idx_width_, idx_width_, block.ftq_idx);
  set_bits(dut_->gm_ifu_cmt_count, lane * 5, 5, block.count);
  dut_->gm_ifu_cmt_valid |= 1u << lane;
  if (alloc_idx_.found()) {
    occupancy_sum_ += (alloc_idx_.read() - block.ftq_idx) & (options_.ftq_entries - 1);
    queue_sum_ += training_queue_.read();
    occupancy_samples_++;
  }

  misfetched_.erase(block.ftq_idx);
  if (loop_) loop_->committed(block.ftq_idx);
  remember_block_start(block.id);
  for (const Record &record : records_) {
    if (record.block != block.id) continue;
    if (options_.owners || trap_owner_rows()) train_owner(record);
    if (!steps_[record.step].trap) {
      committed_instructions_++;
      if (decode(steps_[record.step].bits).cti == Cti::cond) committed_conditionals_++;
    }
    if (record.step != next_commit_step_) {
      while (next_commit_step_ < steps_.size() && steps_[next_commit_step_].trap) next_commit_step_++;
      if (record.step != next_commit_step_)
        fail("committed step " + std::to_string(record.step) + " where the trace continues at step " +
             std::to_string(next_commit_step_));
    }
    next_commit_step_ = record.step + 1;
    committed_++;
    if (options_.no_warm_misfetch) committed_pcs_[record.pc & ((1ull << 56) - 1)]++;
  }
  while (!records_.empty() && records_.front().block == block.id) records_.pop_front();
  blocks_.pop_front();
  last_progress_ = cycle_;
}

// A mispredict that leaves no rest of its block ends the block, so the back end may commit it in
// the cycle the mispredict is presented, once every older block has gone and a lane is left.
bool Testbench::meet_lane(const Resolve &resolve, unsigned &lane) const {
  if (resolve.kind != kMispredict || (!resolve.taken && resolve.slot == 0)) return false;
  if (blocks_.empty() || blocks_.front().id != resolve.block) return false;
  const BackBlock &block = blocks_.front();
  if (block.released || block.unresolved != 1) return false;
  if (options_.commit_hold && cycle_ % 1500 < options_.commit_hold) return false;
  if (hold_commits_ || (hold_block_ && block.id == hold_block_) || commit_limit_ == 0) return false;
  lane = (dut_->gm_ifu_cmt_valid & 1) + ((dut_->gm_ifu_cmt_valid >> 1) & 1);
  return lane < 2;
}

void Testbench::drive_serialize() {
  if (!ser_.active || ser_.presented || ser_.due > cycle_) return;
  if (holds_->hold_serialize()) return;
  for (const BackBlock &block : blocks_) {
    if (block.id == ser_.block) break;
    return;
  }
  for (const Resolve &resolve : resolves_)
    if (resolve.block == ser_.block) return;
  // an injected serializing commit waits for the prediction side to stream, within a bound
  if (ser_.injected && streak_ < options_.streaming && cycle_ < ser_.due + 40) return;

  dut_->gm_ifu_ser_valid = 1;
  dut_->gm_ifu_ser_ftq_idx = ser_.ftq_idx;
  dut_->gm_ifu_ser_offset = ser_.offset;
  dut_->gm_ifu_ser_pc = ser_.restart;
  dut_->gm_ifu_ser_priv = ser_.mode.priv;
  dut_->gm_ifu_ser_satp_mode = ser_.mode.satp_mode();
  dut_->gm_ifu_ser_asid = ser_.mode.asid();
  dut_->gm_ifu_ser_cmd = ser_.command;
  dut_->gm_ifu_ser_sfence_addr_valid = ser_.addr_valid;
  dut_->gm_ifu_ser_sfence_asid_valid = ser_.asid_valid;
  dut_->gm_ifu_ser_sfence_addr = ser_.addr;
  dut_->gm_ifu_ser_sfence_asid = ser_.asid;
  ser_.presented = true;
  note("serializing commit presented for entry %u", ser_.ftq_idx);

  request_ = Request();
  request_.active = true;
  request_.serialize = true;
  request_.ftq_idx = ser_.ftq_idx;
  request_.offset = ser_.offset;
  request_.pc = ser_.pc;
  request_.target = ser_.restart;
  request_.presented = cycle_;
  request_.label = "serialize";
  request_.ser = ser_;
  request_.injected = ser_.injected;
  request_.streak = streak_;

  // age rule, younger redirect in the same cycle: present a bogus mispredict that must be dropped
  if ((options_.age_test & 2) && ser_.offset < 15) {
    dut_->gm_ifu_res_valid = 1;
    set_bits(dut_->gm_ifu_res_ftq_idx, 0, idx_width_, ser_.ftq_idx);
    set_bits(dut_->gm_ifu_res_offset, 0, 4, std::min(15u, ser_.offset + 1));
    set_bits(dut_->gm_ifu_res_slot, 0, 1, 1);
    set_bits(dut_->gm_ifu_res_kind, 0, 2, kMispredict);
    set_bits(dut_->gm_ifu_res_taken, 0, 1, 1);
    set_bits(dut_->gm_ifu_res_target, 0, 64, 0x80000000ull);
  }
}

// a fence.i with a change to user mode that the age rule must drop, and a read of RECONFIGS that shows it was
void Testbench::present_dropped_serialize(unsigned ftq_idx, unsigned offset, const char *what) {
  dut_->gm_ifu_ser_valid = 1;
  dut_->gm_ifu_ser_ftq_idx = ftq_idx;
  dut_->gm_ifu_ser_offset = offset;
  dut_->gm_ifu_ser_pc = steps_.front().pc;
  dut_->gm_ifu_ser_priv = 0;
  dut_->gm_ifu_ser_satp_mode = 0;
  dut_->gm_ifu_ser_asid = 0;
  dut_->gm_ifu_ser_cmd = kCommandFenceI;
  dut_->gm_ifu_ser_sfence_addr_valid = 0;
  dut_->gm_ifu_ser_sfence_asid_valid = 0;
  ApbAccess read;
  read.address = kRegReconfigs;
  read.capture_reconfigs = true;
  read.what = what;
  apb_queue_.push_back(read);
}

void Testbench::drive_resolve() {
  if (dut_->gm_ifu_ser_valid) return;
  // age rule, a younger serializing commit in the cycle a redirect is applied: a fence.i with a change to user mode
  // later in the redirected entry, which must be dropped with its command and mode. The entry must still be the
  // oldest, as it would be for a serializing instruction at commit.
  if ((options_.age_test & 16) && request_.active && !request_.serialize && request_.presented + 1 == cycle_ &&
      request_.offset < 15 && !blocks_.empty() && blocks_.front().ftq_idx == request_.ftq_idx &&
      !blocks_.front().released) {
    present_dropped_serialize(request_.ftq_idx, request_.offset + 1,
                              "RECONFIGS after a dropped younger serializing commit");
    younger_serializing_++;
    note("younger serializing commit presented for entry %u offset %u, to be dropped", request_.ftq_idx,
         request_.offset + 1);
    return;
  }
  // age rule, a younger redirect in the cycle after a redirect: present a bogus mispredict behind
  // the point of the one presented in the last cycle, which must be dropped
  if ((options_.age_test & 8) && request_.active && !request_.serialize && request_.presented + 1 == cycle_ &&
      request_.offset < 15) {
    dut_->gm_ifu_res_valid = 1;
    set_bits(dut_->gm_ifu_res_ftq_idx, 0, idx_width_, request_.ftq_idx);
    set_bits(dut_->gm_ifu_res_offset, 0, 4, request_.offset + 1);
    set_bits(dut_->gm_ifu_res_slot, 0, 1, 1);
    set_bits(dut_->gm_ifu_res_kind, 0, 2, kMispredict);
    set_bits(dut_->gm_ifu_res_taken, 0, 1, 1);
    set_bits(dut_->gm_ifu_res_target, 0, 64, 0x80000000ull);
    note("younger mispredict presented for entry %u offset %u, to be dropped", request_.ftq_idx, request_.offset + 1);
    return;
  }
  std::sort(resolves_.begin(), resolves_.end(), [](const Resolve &a, const Resolve &b) { return a.step < b.step; });
  unsigned lane = 0;
  for (size_t i = 0; i < resolves_.size() && lane < 2;) {
    Resolve &resolve = resolves_[i];
    if (resolve.due > cycle_) {
      i++;
      continue;
    }
    if ((resolve.kind != kResolved && request_.active && !resolve.pair) ||
        (resolve.kind == kResolved && hold_resolves_)) {
      i++;
      continue;
    }
    // a mispredict that ends its block waits, within a bound, until its block can commit with it
    unsigned meet = 2;
    bool meets = options_.commit_meet && meet_lane(resolve, meet);
    if (options_.commit_meet && !meets && resolve.kind == kMispredict && (resolve.taken || resolve.slot == 1) &&
        cycle_ < resolve.due + 64) {
      meet_deferred_++;
      i++;
      continue;
    }
    set_bits(dut_->gm_ifu_res_ftq_idx, lane * idx_width_, idx_width_, resolve.ftq_idx);
    set_bits(dut_->gm_ifu_res_offset, lane * 4, 4, resolve.offset);
    set_bits(dut_->gm_ifu_res_slot, lane, 1, resolve.slot);
    set_bits(dut_->gm_ifu_res_kind, lane * 2, 2, resolve.kind);
    set_bits(dut_->gm_ifu_res_taken, lane, 1, resolve.taken);
    set_bits(dut_->gm_ifu_res_target, lane * 64, 64, resolve.target);
    dut_->gm_ifu_res_valid |= 1u << lane;
    lane++;

    for (BackBlock &block : blocks_)
      if (block.id == resolve.block && block.unresolved) block.unresolved--;

    bool injected = resolve.label.rfind("injected", 0) == 0;
    if (resolve.kind == kMispredict && !injected && decode(steps_[resolve.step].bits).cti == Cti::cond) {
      conditional_mispredicts_++;
      if (resolve.pred_taken && resolve.taken) conditional_wrong_target_++;
    }
    // an injected mispredict carries the architectural outcome, so it is not the design's own. An instruction that
    // an older redirect squashed after its mispredict can be mispredicted again, and it is counted once.
    if (resolve.kind == kMispredict && !injected && resolve.step >= options_.warmup &&
        mispredicted_steps_.insert(resolve.step).second) {
      late_mispredicts_[cti_name(decode(steps_[resolve.step].bits).cti)]++;
      late_mispredicts_["any"]++;
    }

    if (resolve.kind != kResolved) {
      note("%s presented for entry %u offset %u, target %llx", resolve.label.c_str(), resolve.ftq_idx, resolve.offset,
           (unsigned long long)resolve.target);
      Request presented;
      presented.active = true;
      presented.kind = resolve.kind;
      presented.ftq_idx = resolve.ftq_idx;
      presented.offset = resolve.offset;
      presented.pc = steps_[resolve.step].pc;
      presented.taken = resolve.taken;
      presented.target = resolve.target;
      presented.presented = cycle_;
      presented.label = resolve.label;
      presented.injected = injected;
      presented.step = resolve.step;
      presented.streak = streak_;
      // an older redirect may follow one that is not applied yet
      if (request_.active && resolve.pair)
        queued_ = presented;
      else
        request_ = presented;

      // age rule, older redirect in the same cycle: a serializing commit later in the same entry must be dropped
      bool oldest = !blocks_.empty() && blocks_.front().id == resolve.block;
      if ((options_.age_test & 1) && oldest && resolve.offset < 15 && !dut_->gm_ifu_ser_valid) {
        present_dropped_serialize(resolve.ftq_idx, resolve.offset + 1, "RECONFIGS after a dropped serializing commit");
      }

      // a refetch of the same instruction in the same cycle yields to the mispredict
      if ((options_.age_test & 4) && lane == 1 && resolve.kind == kMispredict) {
        set_bits(dut_->gm_ifu_res_ftq_idx, idx_width_, idx_width_, resolve.ftq_idx);
        set_bits(dut_->gm_ifu_res_offset, 4, 4, resolve.offset);
        set_bits(dut_->gm_ifu_res_slot, 1, 1, resolve.slot);
        set_bits(dut_->gm_ifu_res_kind, 2, 2, kRefetch);
        dut_->gm_ifu_res_valid |= 2;
        lane = 2;
      }
    }
    resolves_.erase(resolves_.begin() + i);

    if (meets) {
      unsigned entry = blocks_.front().ftq_idx;
      blocks_.front().complete = true;
      commit_front(meet);
      meetings_++;
      meet_lane1_ += meet == 1;
      meet_first_ += entry == 0;
      meet_last_ += entry == options_.ftq_entries - 1;
      note("entry %u committed on lane %u with its mispredict", entry, meet);
    }
  }
}

std::string Testbench::meet_report(bool &target_met) {
  char text[300];
  std::snprintf(text, sizeof text,
                "%llu mispredicts presented with the commit of their block (at least %u), %llu on commit lane 1, "
                "%llu at entry 0, %llu at entry %u, %llu cycles a mispredict waited for its block",
                (unsigned long long)meetings_, options_.commit_meet, (unsigned long long)meet_lane1_,
                (unsigned long long)meet_first_, (unsigned long long)meet_last_, options_.ftq_entries - 1,
                (unsigned long long)meet_deferred_);
  if (meetings_ < options_.commit_meet || !meet_lane1_ || !meet_first_ || !meet_last_) target_met = false;
  return text;
}

void Testbench::refetch_now() {
  std::vector<size_t> candidates;
  for (size_t i = 0; i < records_.size(); i++) {
    const Record &record = records_[i];
    if (record.straddle && !options_.refetch_straddle) continue;
    if (options_.refetch_straddle && !record.straddle) continue;
    candidates.push_back(i);
  }
  if (candidates.empty()) return;
  size_t index = candidates[random_.range(0, candidates.size() - 1)];
  refetch_record(index, records_[index].straddle ? "refetch-straddle" : "refetch");
}

bool Testbench::refetch_record(size_t index, const std::string &label) {
  for (const Resolve &resolve : resolves_)
    if (resolve.kind != kResolved) return false;
  refetch_at(index, label);
  return true;
}

// the marked instruction is held uncommitted while the blocks after it walk enough pages to push its own page out
// of the ITLB, and is then refetched with a page fault forced on the walk that the refetch needs
void Testbench::directed_refetch() {
  for (FaultTarget &target : fault_targets_) {
    if (target.state != FaultTarget::held) continue;
    if (target.blocks_after < options_.refetch_fault && cycle_ < target.armed_cycle + 8000) return;
    size_t index = records_.size();
    for (size_t i = 0; i < records_.size(); i++)
      if (records_[i].step == target.step) index = i;
    if (index == records_.size()) {
      fail("marked instruction at " + std::to_string(target.pc) + " left the back end before its refetch");
      target.state = FaultTarget::done;
      hold_block_ = 0;
      return;
    }
    uint64_t faulting = target.straddle ? target.pc + 2 : target.pc;
    if (!refetch_record(index, "refetch-fault")) return;
    walker_->forced_pages.insert((faulting >> 12) & ((1ull << 36) - 1));
    target.state = FaultTarget::refetched;
    hold_block_ = 0;
    note("directed refetch of %llx after %u blocks", (unsigned long long)target.pc, target.blocks_after);
    return;
  }
}

// the fault after a directed refetch must name the instruction itself
bool Testbench::directed_fault(const Lane &lane, const Step &step) {
  for (FaultTarget &target : fault_targets_) {
    if (target.state != FaultTarget::refetched || target.step != arch_) continue;
    char text[240];
    // the ITLB still held the page, so the next pass through the program tries again
    if (!lane.exc) {
      uint64_t faulting = target.straddle ? target.pc + 2 : target.pc;
      walker_->forced_pages.erase((faulting >> 12) & ((1ull << 36) - 1));
      target.state = FaultTarget::idle;
      target.retries++;
      note("refetch of %llx hit in the ITLB", (unsigned long long)target.pc);
      return false;
    }
    uint64_t tval = target.straddle ? (target.pc + 2) & ~0xfffull : target.pc;
    if (lane.pc != step.pc || lane.cause != 12 || lane.tval != tval) {
      std::snprintf(text, sizeof text,
                    "fault after the refetch of the instruction at %llx carries pc %llx cause %u tval %llx, expected pc "
                    "%llx cause 12 tval %llx",
                    (unsigned long long)target.pc, (unsigned long long)lane.pc, lane.cause,
                    (unsigned long long)lane.tval, (unsigned long long)step.pc, (unsigned long long)tval);
      fail(text);
    }
    target.state = FaultTarget::done;
    Resolve refetch;
    refetch.due = cycle_ + 1;
    refetch.step = arch_;
    refetch.ftq_idx = lane.ftq_idx;
    refetch.offset = lane.offset;
    refetch.kind = kRefetch;
    refetch.label = "refetch-after-fault";
    resolves_.push_back(refetch);
    discarding_ = true;
    return true;
  }
  return false;
}

void Testbench::schedule_resolve(const Record &record, unsigned kind, bool taken, uint64_t target,
                                 const std::string &label, bool pred_taken) {
  Resolve resolve;
  resolve.due = cycle_ + random_.range(1, std::max(1u, options_.resolve_delay));
  resolve.block = record.block;
  resolve.step = record.step;
  resolve.ftq_idx = record.ftq_idx;
  resolve.offset = record.offset;
  resolve.slot = record.slot;
  resolve.kind = kind;
  resolve.taken = taken;
  resolve.target = target;
  resolve.label = label;
  resolve.pred_taken = pred_taken;
  resolves_.push_back(resolve);
  for (BackBlock &block : blocks_)
    if (block.id == record.block) block.unresolved++;
}

void Testbench::new_record(Record &record) {
  if (blocks_.empty() || blocks_.back().ftq_idx != record.ftq_idx || blocks_.back().complete ||
      blocks_.back().released) {
    if (!blocks_.empty()) {
      blocks_.back().complete = true;
      blocks_.back().due = cycle_ + random_.range(0, options_.commit_delay);
    }
    // an entry skipped between two delivered blocks held only the first half of a straddling
    // instruction, and it is committed in its place in the order
    unsigned mask = options_.ftq_entries - 1;
    if (((record.ftq_idx - last_entry_) & mask) == 2) {
      BackBlock empty;
      empty.id = next_block_id_++;
      empty.ftq_idx = (last_entry_ + 1) & mask;
      empty.complete = true;
      empty.due = cycle_;
      blocks_.push_back(empty);
    }
    last_entry_ = record.ftq_idx;
    for (FaultTarget &target : fault_targets_)
      if (target.state == FaultTarget::held) target.blocks_after++;
    BackBlock block;
    block.id = next_block_id_++;
    block.ftq_idx = record.ftq_idx;
    blocks_.push_back(block);
  }
  record.block = blocks_.back().id;
  blocks_.back().count++;
  records_.push_back(record);
}

void Testbench::start_serialize(const Record &record, Serialize ser) {
  ser.active = true;
  ser.block = record.block;
  ser.ftq_idx = record.ftq_idx;
  ser.offset = record.offset;
  ser.pc = record.pc;
  ser.due = cycle_ + random_.range(1, 4);
  for (BackBlock &block : blocks_)
    if (block.id == record.block) block.released = true;
  ser_ = ser;
  discarding_ = true;
  note("serializing instruction at %llx (entry %u offset %u), restart %llx", (unsigned long long)ser.pc, ser.ftq_idx,
       ser.offset, (unsigned long long)ser.restart);
}

// a fetch may return any value a halfword held since the program started, because a store is not visible to
// fetch before the next fence.i
void Testbench::remember_store(const Step &step, const Store &store) {
  Translation where = translate(image_, step.mode, store.address & ~1ull);
  uint64_t physical = where.ok ? where.physical : store.address & ~1ull;
  for (uint64_t half = physical; half < physical + store.size + 1; half += 2) {
    std::vector<uint16_t> &values = written_[half];
    if (values.size() < 64) values.push_back(image_.read16(half));
  }
}

bool Testbench::seen_in_memory(uint64_t physical, uint16_t half) const {
  if (image_.read16(physical) == half || original_.read16(physical) == half) return true;
  auto found = written_.find(physical);
  return found != written_.end() && std::find(found->second.begin(), found->second.end(), half) != found->second.end();
}

void Testbench::check_memory(const Lane &lane) {
  if (lane.exc || ser_.active) return;
  Translation low = translate(image_, mode_, lane.pc);
  if (!low.ok) return;
  bool same = seen_in_memory(low.physical, uint16_t(lane.bits));
  uint32_t bits = image_.read16(low.physical);
  if (!lane.rvc) {
    Translation high = translate(image_, mode_, lane.pc + 2);
    if (!high.ok) return;
    same = same && seen_in_memory(high.physical, uint16_t(lane.bits >> 16));
    bits |= uint32_t(image_.read16(high.physical)) << 16;
  }
  if (!same) {
    char text[160];
    std::snprintf(text, sizeof text, "delivered bits %08x at pc %llx differ from memory %08x", lane.bits,
                  (unsigned long long)lane.pc, bits);
    fail(text);
  }
}

void Testbench::accept_lane(const Lane &lane) {
  last_lane_ = lane;
  observe_reconfig_lane(lane);
  last_lane_cycle_ = cycle_;
  if (fresh_block_check_) {
    if (fresh_block_started_ && lane.ftq_idx != fresh_block_idx_) {
      fresh_block_check_ = false;
    } else {
      fresh_block_started_ = true;
      fresh_block_idx_ = lane.ftq_idx;
      // returns take the cleared stack and direct jumps the predecoded target, so only these kinds can show
      // an entry trained by another owner
      Cti kind = lane.exc ? Cti::none : decode(lane.bits).cti;
      bool table_steered = kind == Cti::cond || kind == Cti::ijmp || kind == Cti::icall;
      if (lane.pred_taken && table_steered)
        fail(std::string("first block after a switch to an unused context predicts a taken ") + cti_name(kind));
    }
  }
  note("lane pc %llx bits %08x entry %u offset %u slot %d/%u taken %d target %llx%s%s", (unsigned long long)lane.pc,
       lane.bits, lane.ftq_idx, lane.offset, lane.slot_valid, lane.slot, lane.pred_taken,
       (unsigned long long)lane.pred_target, lane.exc ? " fault" : "", discarding_ ? " (discarded)" : "");
  std::string error = model_->deliver(lane);
  if (!error.empty()) fail("reference model: " + error);
  check_memory(lane);
  if ((options_.owners || trap_owner_rows()) && !in_reset_) check_owner_prediction(lane);
  if (full_) full_->lane(lane);

  if (discarding_ || trace_done_) {
    wrong_path_++;
    return;
  }
  on_path(lane);
}

void Testbench::on_path(const Lane &lane) {
  on_path_++;
  char text[200];
  if (arch_ >= steps_.size()) {
    trace_done_ = true;
    return;
  }
  const Step &step = steps_[arch_];
  Record record;
  record.step = arch_;
  record.pc = lane.pc;
  record.ftq_idx = lane.ftq_idx;
  record.offset = lane.offset;
  record.slot_valid = lane.slot_valid;
  record.slot = lane.slot;
  record.straddle = !lane.rvc && !lane.exc && lane.offset == 0;

  if (step.trap) {
    if (!lane.exc || lane.pc != step.pc) {
      std::snprintf(text, sizeof text, "expected a fetch fault at %llx, got %s at %llx", (unsigned long long)step.pc,
                    lane.exc ? "a fault" : "an instruction", (unsigned long long)lane.pc);
      fail(text);
      return;
    }
    unsigned cause = step.cause == 12 ? 12 : 1;
    if (lane.cause != cause || lane.tval != step.tval) {
      std::snprintf(text, sizeof text, "fault at %llx has cause %u tval %llx, expected cause %u tval %llx",
                    (unsigned long long)lane.pc, lane.cause, (unsigned long long)lane.tval, cause,
                    (unsigned long long)step.tval);
      fail(text);
    }
    if (full_ && full_->refetch_trap(lane)) return;
    new_record(record);
    if (arch_ + 1 >= steps_.size()) {
      fail("trace ends at a fault");
      return;
    }
    Serialize ser;
    ser.restart = steps_[arch_ + 1].pc;
    ser.mode = steps_[arch_ + 1].mode;
    ser.resume_step = arch_ + 1;
    start_serialize(record, ser);
    return;
  }

  if (directed_fault(lane, step)) return;
  if (lane.exc) {
    bool axi = false;
    bool walk = false;
    for (uint64_t address : {lane.pc, lane.pc + 2}) {
      Translation where = translate(image_, mode_, address);
      axi = axi || (where.ok && l2_->injected(where.physical & ~63ull));
      walk = walk || walker_->injected_pages.count((address >> 12) & ((1ull << 36) - 1)) != 0;
    }
    if (lane.pc == step.pc && (axi || walk)) {
      unsigned cause = axi ? 1 : 12;
      // an AXI error names the part of the instruction that the failed read had to supply, so a
      // 32-bit instruction across a 32-byte block end may report its second half; the injected
      // lines of the whole run do not tell which read failed, so either half of a failed line is taken
      bool tval_ok = lane.tval == lane.pc;
      if (axi && (step.bits & 3) == 3 && (lane.pc & 31) == 30 && lane.tval == lane.pc + 2) {
        Translation second = translate(image_, mode_, lane.pc + 2);
        tval_ok = second.ok && l2_->injected(second.physical & ~63ull);
      }
      if (lane.cause != cause || (axi && !tval_ok)) {
        std::snprintf(text, sizeof text, "injected %s fault at %llx delivered with cause %u tval %llx",
                      axi ? "AXI" : "walk", (unsigned long long)lane.pc, lane.cause, (unsigned long long)lane.tval);
        fail(text);
      }
      Resolve refetch;
      refetch.due = cycle_ + 1;
      refetch.step = arch_;
      refetch.ftq_idx = lane.ftq_idx;
      refetch.offset = lane.offset;
      refetch.kind = kRefetch;
      refetch.label = "refetch-after-fault";
      resolves_.push_back(refetch);
      discarding_ = true;
      return;
    }
    std::snprintf(text, sizeof text, "unexpected fetch fault (cause %u) at %llx, trace continues at %llx", lane.cause,
                  (unsigned long long)lane.pc, (unsigned long long)step.pc);
    fail(text);
    return;
  }

  if (lane.pc != step.pc || lane.bits != step.bits) {
    std::snprintf(text, sizeof text, "delivered %08x at %llx where the trace executes %08x at %llx", lane.bits,
                  (unsigned long long)lane.pc, step.bits, (unsigned long long)step.pc);
    fail(text);
    return;
  }

  new_record(record);
  if (options_.refetch_fault) {
    Translation where = translate(image_, mode_, lane.pc);
    for (FaultTarget &target : fault_targets_) {
      if (target.state != FaultTarget::idle || !where.ok || where.physical != target.physical) continue;
      target.state = FaultTarget::held;
      target.pc = lane.pc;
      target.step = arch_;
      target.block = record.block;
      target.straddle = record.straddle;
      target.armed_cycle = cycle_;
      target.blocks_after = 0;
      hold_block_ = record.block;
    }
  }
  Store store;
  bool traps_here = arch_ + 1 < steps_.size() && steps_[arch_ + 1].trap && steps_[arch_ + 1].pc == step.pc;
  if (store_of(step, store) && !traps_here) {
    remember_store(step, store);
    apply_store(image_, step, store);
  }

  Insn insn = decode(step.bits);
  if (traps_here) {
    if (arch_ + 2 >= steps_.size()) {
      trace_done_ = true;
      return;
    }
    Serialize ser;
    ser.restart = steps_[arch_ + 2].pc;
    ser.mode = steps_[arch_ + 2].mode;
    ser.resume_step = arch_ + 2;
    start_serialize(record, ser);
    return;
  }
  if (arch_ + 1 >= steps_.size()) {
    arch_++;
    trace_done_ = true;
    if (!blocks_.empty()) {
      blocks_.back().complete = true;
      blocks_.back().due = cycle_;
    }
    return;
  }
  const Step &next = steps_[arch_ + 1];
  if (insn.serializing || (want_synthetic_ser_ && !is_cti(insn.cti) && apb_queue_.empty() && !apb_busy_)) {
    Serialize ser;
    ser.restart = next.pc;
    ser.mode = next.trap ? mode_after(step) : next.mode;
    ser.resume_step = arch_ + 1;
    if (insn.fence_i) ser.command = kCommandFenceI;
    if (insn.sfence_vma) {
      ser.command = kCommandSfence;
      ser.addr_valid = insn.rs1 != 0;
      ser.asid_valid = insn.rs2 != 0;
      ser.addr = step.rs1_value;
      ser.asid = unsigned(step.rs2_value & 0xffff);
    }
    ser.synthetic = !insn.serializing;
    if (options_.owners && ser.synthetic) ser.mode.priv = owner_priv_;
    start_serialize(record, ser);
    return;
  }

  uint64_t fallthrough = lane.pc + insn.length;
  uint64_t predicted = lane.pred_taken ? lane.pred_target : fallthrough;
  uint64_t actual = next.pc;
  if (loop_ && insn.cti == Cti::cond)
    loop_->branch(lane, insn.length, insn.offset, lane.pred_taken, actual != fallthrough, arch_);
  if (predicted != actual) {
    if (!is_cti(insn.cti)) {
      std::snprintf(text, sizeof text, "path leaves the trace at non-control instruction %llx (next %llx, predicted %llx)",
                    (unsigned long long)lane.pc, (unsigned long long)actual, (unsigned long long)predicted);
      fail(text);
      return;
    }
    bool taken = actual != fallthrough;
    std::string label = std::string("mispredict-") + cti_name(insn.cti) + "-slot" + std::to_string(lane.slot) +
                        (taken ? "-taken" : "-nottaken");
    schedule_resolve(record, kMispredict, taken, taken ? actual : 0, label, lane.pred_taken);
    if (full_) full_->mispredicted(lane, taken, actual);
    last_entry_ = record.ftq_idx;
    discarding_ = true;
    arch_++;
    return;
  }
  if (insn.cti == Cti::cond || insn.cti == Cti::ijmp || insn.cti == Cti::icall || insn.cti == Cti::ret)
    schedule_resolve(record, kResolved, lane.pred_taken, lane.pred_taken ? lane.pred_target : 0, "", lane.pred_taken);
  arch_++;

  // the block is known to be whole when its exit or its limit has been delivered
  uint64_t start = block_start_of(lane, insn.length);
  bool last = lane.pred_taken || (lane.slot_valid && lane.slot == 1) || lane.pc + insn.length == block_limit(start);
  if (last && !blocks_.empty() && blocks_.back().id == record.block) {
    blocks_.back().complete = true;
    blocks_.back().due = cycle_ + random_.range(0, options_.commit_delay);
  }
}

}  // namespace gm
