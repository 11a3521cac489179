#include <algorithm>
#include <cstdarg>
#include <cstdio>
#include <cstring>
#include <string>
#include <vector>

#include "gm_tb.h"
#include "gm_tb_ports.h"
#include "verilated.h"
#include "verilated_vpi.h"

namespace gm {

Testbench::Testbench(const Options &options)
    : options_(options), context_(new VerilatedContext), random_(options.seed) {
  context_->randReset(options.zero_init ? 0 : 2);
  context_->fatalOnError(false);
  if (options.assertions_off) context_->assertOn(false);
  context_->randSeed(int(options.seed));
  dut_.reset(new Vgm_ifu(context_.get(), "TOP"));
  idx_width_ = 0;
  while ((1u << idx_width_) < options.ftq_entries) idx_width_++;
}

Testbench::~Testbench() { dut_->final(); }

bool Testbench::probes_ready() {
  const std::string top = "TOP.gm_ifu.";
  rdr_valid_ = Probe(top + "gm_iag_rdr_valid");
  rdr_kind_ = Probe(top + "gm_iag_rdr_kind");
  rdr_ftq_idx_ = Probe(top + "gm_iag_rdr_ftq_idx");
  rdr_fetch_idx_ = Probe(top + "gm_iag_rdr_fetch_idx");
  rdr_fetch_offset_ = Probe(top + "gm_iag_rdr_fetch_offset");
  fire_ = Probe(top + "gm_icache_fetch_fire_f0");
  fetch_idx_ = Probe(top + "gm_ftq_fetch_idx_f0");
  fetch_epoch_probe_ = Probe(top + "gm_ftq_fetch_epoch_f0");
  fetch_offset_ = Probe(top + "gm_ftq_fetch_offset_f0");
  fetch_pc_ = Probe(top + "gm_icache_fetch_pc_f0");
  history_ = Probe(top + "u_ghm.gm_ghm_obs_fix_hist");
  history_count_ = Probe(top + "u_ghm.gm_ghm_obs_fix_count");
  ras_pointer_ = Probe(top + "u_ras.gm_ras_obs_fix_ptr");
  ras_top_ = Probe(top + "u_ras.gm_ras_obs_fix_top");
  alloc_idx_ = Probe(top + "gm_iag_alloc_idx");
  training_queue_ = Probe(top + "u_ghm.u_trnq.gm_ghm_used_t");
  training_drop_ = Probe(top + "gm_ghm_trn_drop");
  cbp_training_valid_ = Probe(top + "gm_ghm_trn_cbp_valid");
  cbp_training_ready_ = Probe(top + "gm_cbp_trn_ready");
  fetch_valid_ = Probe(top + "gm_ftq_fetch_valid_f0");
  fetch_ready_ = Probe(top + "gm_icache_fetch_ready_f0");
  cbp_stall_ = Probe(top + "gm_cbp_stall_p0");
  btb_stall_ = Probe(top + "gm_btb_stall_p0");
  ijp_stall_ = Probe(top + "gm_ijp_stall_p0");
  dip_stall_ = Probe(top + "gm_dip_stall_p0");
  room_ = Probe(top + "gm_ftq_room_p0");
  block_valid_ = Probe(top + "gm_iag_valid_p0");
  entry_wait_ = Probe(top + "u_iag.gm_iag_wait_q");
  entry_free_ = Probe(top + "u_iag.gm_iag_x_free");
  way_matches_ = Probe(top + "u_iag.gm_iag_way_hit");
  selection_entry_ = Probe(top + "u_iag.gm_iag_idx_q");
  predicted_way_ = Probe(top + "u_iag.gm_iag_way_q");
  queue_drops_ = Probe(top + "u_ghm.u_trnq.gm_ghm_drops_t");
  queue_head_ = Probe(top + "u_ghm.u_trnq.gm_ghm_head_t_q");
  queue_reads_ = Probe(top + "u_ghm.u_trnq.gm_ghm_read_t_q");
  cbp_record_valid_ = Probe(top + "u_cbp.u_train.gm_cbp_rec_valid_q");
  cbp_need_ = Probe(top + "u_cbp.u_train.gm_cbp_op_need_t");
  cbp_ready_ = Probe(top + "u_cbp.u_train.gm_cbp_op_ready_t");
  cbp_bim_need_ = Probe(top + "u_cbp.u_train.gm_cbp_bop_need_t");
  cbp_bim_ready_ = Probe(top + "u_cbp.u_train.gm_cbp_bop_ready_t");
  cbp_trained_slots_ = Probe(top + "u_cbp.u_train.gm_cbp_trn_t");
  cbp_outcomes_ = Probe(top + "u_cbp.u_train.gm_cbp_out_t");
  cbp_directions_ = Probe(top + "u_cbp.u_train.gm_cbp_taken_t");
  iag_advance_ = Probe(top + "gm_iag_adv_p0");
  iag_no_entry_ = Probe(top + "u_iag.gm_iag_noent");
  iag_dinfo_ = Probe(top + "u_iag.gm_iag_sel_dinfo");
  iag_dinfo_valid_ = Probe(top + "u_iag.gm_iag_dinfo_valid");
  iag_directions_ = Probe(top + "gm_cbp_taken_p0");
  iag_taken_ = Probe(top + "u_iag.gm_iag_sel_hist_taken");
  btb_accept_ = Probe(top + "u_btb.u_train.gm_btb_accept");
  btb_do_own_ = Probe(top + "u_btb.u_train.gm_btb_in_do_a");
  btb_target_check_ = Probe(top + "u_btb.u_train.gm_btb_in_tgt_check");
  btb_found_ = Probe(top + "u_btb.u_train.gm_btb_in_found");
  btb_merge_ = Probe(top + "u_btb.u_train.gm_btb_merge");
  btb_in_predecessor_ = Probe(top + "u_btb.u_train.gm_btb_in_b");
  btb_busy_ = Probe(top + "u_btb.u_train.gm_btb_rec_vld_t_q");
  bool ready = true;
  if (options_.owners) {
    btb_hit_ = Probe(top + "gm_btb_hit_p0");
    if (!btb_hit_.found()) {
      fail("observation point " + btb_hit_.path() + " is missing");
      ready = false;
    }
  }
  for (const Probe *probe : {&rdr_valid_, &rdr_kind_, &rdr_ftq_idx_, &rdr_fetch_idx_, &rdr_fetch_offset_, &fire_,
                             &fetch_idx_, &fetch_epoch_probe_, &fetch_offset_, &fetch_pc_, &history_, &history_count_,
                             &ras_pointer_, &ras_top_, &alloc_idx_, &training_queue_,
                             &training_drop_, &cbp_training_valid_, &cbp_training_ready_, &fetch_valid_,
                             &fetch_ready_, &cbp_stall_, &btb_stall_, &ijp_stall_, &dip_stall_, &room_,
                             &block_valid_, &entry_wait_, &entry_free_, &queue_drops_,
                             &queue_head_, &queue_reads_, &cbp_record_valid_, &cbp_need_, &cbp_ready_,
                             &cbp_bim_need_, &cbp_bim_ready_, &cbp_trained_slots_, &cbp_outcomes_,
                             &cbp_directions_, &iag_advance_, &iag_no_entry_, &iag_dinfo_,
                             &iag_dinfo_valid_, &iag_directions_, &iag_taken_, &btb_accept_, &btb_do_own_, &btb_target_check_, &btb_found_,
                             &btb_merge_, &btb_in_predecessor_, &btb_busy_}) {
    if (!probe->found()) {
      fail("observation point " + probe->path() + " is missing");
      ready = false;
    }
  }
  if (directed()) ready = directed_probes() && ready;
  if (options_.loop_check) {
    loop_.reset(new LoopCheck(*this));
    ready = loop_->probes() && ready;
  }
  ready = tpf_->probes() && ready;
  if (options_.lp_status || options_.lp_status_timed) {
    status_.reset(new StatusCheck(*this));
    ready = status_->probes() && ready;
  }
  if (!options_.lp_gain.empty()) gain_.reset(new GainRun(*this, options_.lp_gain));
  holds_.reset(new HoldRows(*this));
  return ready;
}

// a record refused by the full queue is charged to every consumer still holding the oldest entry
void Testbench::charge_drops() {
  uint64_t drops = queue_drops_.read();
  if (!drops) return;
  unsigned width = queue_head_.width();
  uint64_t mask = (1ull << width) - 1;
  uint64_t head = queue_head_.read();
  uint64_t reads = queue_reads_.read();
  unsigned consumers = std::min<unsigned>(5, queue_reads_.width() / width);
  for (unsigned consumer = 0; consumer < consumers; consumer++) {
    if (((reads >> (consumer * width)) & mask) != head) continue;
    consumer_drops_[consumer] += drops;
    if (consumer != 0 || !cbp_record_valid_.read()) continue;
    uint64_t blocked = cbp_need_.read() & ~cbp_ready_.read();
    for (int table = 0; table < 4; table++)
      if ((blocked >> table) & 1) cbp_table_drops_[table] += drops;
    if (cbp_bim_need_.read() && !cbp_bim_ready_.read()) cbp_table_drops_[4] += drops;
  }
}

void Testbench::restart_program() {
  std::string error;
  image_ = Image();
  if (!image_.load_elf(options_.elf, error)) fail(error);
  if (full_) full_->place(image_);
  arch_ = 0;
  mode_ = Mode();
  records_.clear();
  blocks_.clear();
  last_entry_ = options_.ftq_entries - 1;
  resolves_.clear();
  next_commit_step_ = 0;
  discarding_ = false;
  trace_done_ = false;
  ser_ = Serialize();
  request_ = Request();
  ctrl_pending_ = ctrl_active_ = kCtrlReset;
  context_pending_ = context_active_ = 0;
  flush_pending_ = 0;
  want_synthetic_ser_ = false;
  apb_queue_.clear();
  apb_busy_ = false;
  apb_access_phase_ = false;
  l2_->reset();
  walker_->reset();
  model_->reset(steps_.front().pc);
  model_->configure(false, true);
  written_.clear();
  stack_unspecified_ = false;
  mispredicted_steps_.clear();
  fetch_epoch_known_ = false;
  expect_restart_fetch_ = false;
  first_fetch_ = true;
  reconfig_open_ = false;
  history_checks_.clear();
  history_sample_next_ = false;
  reconfigs_ = 0;
  if (loop_) loop_->reset();
  if (full_) full_->reset();
  tpf_->reset();
}

void Testbench::hard_reset(unsigned cycles) {
  in_reset_ = true;
  // reset is asserted with a falling edge, as on the chip; an event-driven simulator does not
  // run the asynchronous reset branch for a value that was low from the start
  dut_->rst_n = 1;
  dut_->eval();
  dut_->rst_n = 0;
  dut_->gm_ifu_psel = 0;
  dut_->gm_ifu_penable = 0;
  dut_->gm_ifu_res_valid = 0;
  dut_->gm_ifu_cmt_valid = 0;
  dut_->gm_ifu_ser_valid = 0;
  dut_->gm_ifu_r_valid = 0;
  dut_->gm_ifu_ptw_resp_valid = 0;
  dut_->gm_ifu_dec_ready = 0;
  dut_->gm_ifu_ar_ready = 0;
  dut_->gm_ifu_ptw_req_ready = 0;
  dut_->gm_ifu_r_user = 0;
  // ready is ignored in reset, so it is left high
  dut_->gm_ifu_hint_ready = 1;
  dut_->gm_ifu_reset_pc = steps_.front().pc;
  holds_->reset_inputs(cycles);
  // at power-on the reset synchronizer needs two edges before the block is in reset, so the
  // bound checkers are enabled only from then on
  bool power_on = cycle_ == 0;
  if (power_on) context_->assertOn(false);
  for (unsigned i = 0; i < cycles; i++) {
    if (power_on && i == 2 && !options_.assertions_off) context_->assertOn(true);
    dut_->clk = 0;
    dut_->eval();
    context_->timeInc(1);
    std::string active;
    if (dut_->gm_ifu_dec_valid) active += " decode valid";
    if (dut_->gm_ifu_ar_valid) active += " ARVALID";
    if (dut_->gm_ifu_ptw_req_valid) active += " walk request";
    if (dut_->gm_ifu_pready) active += " PREADY";
    if (dut_->gm_ifu_r_ready) active += " RREADY";
    if (dut_->gm_ifu_hint_valid) active += " hint valid";
    // before the first edge after power-on nothing has been reset yet
    if (!active.empty() && cycle_ != 0) fail("port active during reset:" + active);
    dut_->clk = 1;
    dut_->eval();
    context_->timeInc(1);
    if (context_->gotError() || context_->gotFinish()) fail("an assertion failed during reset (message above)");
    cycle_++;
  }
  dut_->rst_n = 1;
  restart_program();
  reset_release_ = cycle_ + 2;
  last_progress_ = cycle_;

  // the first access after reset reads the ID register
  ApbAccess read;
  read.address = kRegId;
  read.expect = kIdValue;
  read.expect_mask = ~0u;
  read.what = "ID in the first cycle after reset";
  apb_queue_.push_back(read);
  ApbAccess params;
  params.address = kRegParams;
  params.expect = log2_of(options_.btb_entries) | (log2_of(options_.ftq_entries) << 8) |
                  (log2_of(options_.ras_entries) << 16) | (options_.cache_ways << 24);
  params.expect_mask = 0x0f0f0f0f;
  params.what = "PARAMS";
  apb_queue_.push_back(params);
  ApbAccess unlisted;
  unlisted.address = 0x044;
  unlisted.expect = 0;
  unlisted.expect_mask = ~0u;
  unlisted.expect_error = true;
  unlisted.what = "unlisted offset 0x044";
  apb_queue_.push_back(unlisted);
  ApbAccess mode;
  mode.address = kRegActiveMode;
  mode.expect = 3 << 4;
  mode.expect_mask = 0xff;
  mode.what = "ACTIVE_MODE after reset";
  apb_queue_.push_back(mode);
  ApbAccess active;
  active.address = kRegActiveCtrl;
  active.expect = kCtrlReset;
  active.expect_mask = ~0u;
  active.what = "ACTIVE_CTRL after reset";
  apb_queue_.push_back(active);

  // the loop predictor's rows start with LP_EN cleared or PART_EN set
  if (options_.lp_off || options_.lp_partition || options_.lp_no_bypass || options_.ctrl_rewrite) {
    ApbAccess write;
    write.write = true;
    write.address = kRegCtrl;
    write.data = kCtrlReset;
    if (options_.lp_off) write.data &= ~GM_IFU_CTRL_LP_EN_MASK;
    if (options_.lp_partition) write.data |= kCtrlPartition;
    if (options_.lp_no_bypass) write.data |= kCtrlPolicy;
    ctrl_pending_ = write.data;
    apb_queue_.push_back(write);
    want_synthetic_ser_ = true;
  }

  tpf_->after_reset();
  holds_->after_reset();
  // partitioning is on from the first serializing commit for the traps that change the owner
  if (trap_owner_rows()) {
    ApbAccess write;
    write.write = true;
    write.address = kRegCtrl;
    write.data = kCtrlReset | kCtrlPartition;
    ctrl_pending_ = write.data;
    apb_queue_.push_back(write);
    write.address = kRegFlush;
    write.data = kFlushBtb;
    flush_pending_ |= kFlushBtb;
    apb_queue_.push_back(write);
  }

  // the measured run restarts once under the prefetch setting it asks for
  if (options_.measure == "prefetch") {
    ApbAccess write;
    write.write = true;
    write.address = kRegCtrl;
    write.data = kCtrlReset;
#ifdef GM_IFU_CTRL_PF_EN_MASK
    if (options_.prefetch_off) write.data &= ~GM_IFU_CTRL_PF_EN_MASK;
#else
    if (options_.prefetch_off) fail("the register header defines no prefetch enable bit, so prefetch cannot be disabled");
#endif
    ctrl_pending_ = write.data;
    apb_queue_.push_back(write);
    want_synthetic_ser_ = true;
  }
}

void Testbench::sample_and_clock() {
  model_->set_cycle(cycle_);
  dut_->clk = 0;
  dut_->eval();
  context_->timeInc(1);

  bool out_of_reset = cycle_ >= reset_release_;
  if (in_reset_ && out_of_reset) in_reset_ = false;

  Lane lanes[kLanes];
  unsigned lane_count = 0;
  uint8_t valid = dut_->gm_ifu_dec_valid;
  if (!out_of_reset && (valid || dut_->gm_ifu_ar_valid || dut_->gm_ifu_ptw_req_valid || dut_->gm_ifu_pready))
    fail("port active before reset has been released");
  bool dec_fire = out_of_reset && valid && dut_->gm_ifu_dec_ready;
  if (dec_fire) {
    if (valid & (valid + 1)) fail("decode valid lanes are not filled from lane 0");
    for (unsigned lane = 0; lane < kLanes && ((valid >> lane) & 1); lane++) {
      Lane &out = lanes[lane_count++];
      out = decode_lane(*dut_, lane, idx_width_);
      if (out.exc) {
        if ((valid >> (lane + 1)) & 1) fail("fault lane is not the last valid lane");
      }
      if (out.rvc && (out.bits >> 16)) fail("compressed instruction with upper bits set");
    }
  }

  bool ar_fire = out_of_reset && dut_->gm_ifu_ar_valid && dut_->gm_ifu_ar_ready;
  uint64_t ar_addr = dut_->gm_ifu_ar_addr;
  unsigned ar_id = dut_->gm_ifu_ar_id, ar_len = dut_->gm_ifu_ar_len, ar_size = dut_->gm_ifu_ar_size;
  unsigned ar_burst = dut_->gm_ifu_ar_burst, ar_prot = dut_->gm_ifu_ar_prot;
  if (ar_fire) {
    // a fill requested around a change of IC_EN may carry either attribute
    unsigned expected = (ctrl_active_ & kCtrlCacheEnable) ? 0xf : 0x3;
    bool settled = cycle_ > cache_enable_changed_ + 64;
    if (dut_->gm_ifu_ar_cache != expected && (settled || (dut_->gm_ifu_ar_cache != 0xf && dut_->gm_ifu_ar_cache != 0x3)))
      fail("ARCACHE " + std::to_string(dut_->gm_ifu_ar_cache) + " where IC_EN gives " + std::to_string(expected));
  }
  bool r_fire = dut_->gm_ifu_r_valid && dut_->gm_ifu_r_ready;
  if (out_of_reset && dut_->gm_ifu_r_valid && !dut_->gm_ifu_r_ready) fail("RREADY low outside reset");
  bool ptw_fire = out_of_reset && dut_->gm_ifu_ptw_req_valid && dut_->gm_ifu_ptw_req_ready;
  uint64_t vpn = dut_->gm_ifu_ptw_req_vpn;
  unsigned asid = dut_->gm_ifu_ptw_req_asid, walk_mode = dut_->gm_ifu_ptw_req_mode;

  bool apb_done = false;
  uint32_t prdata = dut_->gm_ifu_prdata;
  bool pslverr = dut_->gm_ifu_pslverr;
  if (out_of_reset && dut_->gm_ifu_psel && !dut_->gm_ifu_pready) fail("PREADY low outside reset");
  if (apb_busy_ && apb_access_phase_ && dut_->gm_ifu_pready) {
    apb_done = true;
  }

  Observation seen = observe();
  if (loop_) loop_->sample();
  tpf_->sample();
  if (status_) status_->sample();
  holds_->sample();
  if (out_of_reset && directed()) track_advance(seen);
  if (out_of_reset && options_.owners && cycle_ > config_changed_ + 4) {
    bool hit = btb_hit_.read();
    if (ctrl_active_ & kCtrlBtbEnable) {
      btb_on_hits_ += hit;
    } else {
      btb_off_cycles_++;
      if (hit) fail("gm_btb_hit_p0 asserted while BTB_EN is clear");
    }
  }
  if (out_of_reset) {
    training_drops_ += training_drop_.read();
    cbp_trainings_ += cbp_training_valid_.read() && cbp_training_ready_.read();
    // a record leaves the predictor's register when the register is ready again
    if (cbp_record_valid_.read() && cbp_training_ready_.read()) {
      uint64_t wrong = cbp_trained_slots_.read() & (cbp_directions_.read() ^ cbp_outcomes_.read());
      cbp_wrong_slots_ += (wrong & 1) + ((wrong >> 1) & 1);
    }
    charge_drops();
    if (btb_accept_.read()) {
      btb_records_++;
      if (btb_do_own_.read()) {
        btb_own_ops_++;
        btb_target_checks_ += btb_target_check_.read();
        btb_misses_ += !btb_found_.read();
      }
    }
    btb_predecessor_ops_ += btb_merge_.read() && btb_in_predecessor_.read();
    btb_busy_cycles_ += btb_busy_.read();
    if (iag_advance_.read()) {
      iag_blocks_++;
      if (way_matches_.found() && way_matches_.read() == 3) {
        both_way_blocks_++;
        both_way_selected_[unsigned(selection_entry_.read())] = cycle_;
      } else {
        both_way_selected_.erase(unsigned(selection_entry_.read()));
      }
      iag_no_entry_blocks_ += iag_no_entry_.read();
      iag_no_dinfo_blocks_ += !iag_dinfo_valid_.read();
      uint64_t dinfo = iag_dinfo_.read();
      uint64_t directions = iag_directions_.read();
      uint64_t taken = iag_taken_.read();
      for (int slot = 0; slot < 2; slot++) {
        uint64_t field = (dinfo >> (8 * slot)) & 0xff;
        bool conditional = (field >> 7) && ((field >> 4) & 7) == 0;
        if (conditional && ((directions >> slot) & 1) && !((taken >> slot) & 1) && !(slot == 1 && (taken & 1)))
          iag_ignored_taken_++;
      }
    }
  }

  dut_->clk = 1;
  dut_->eval();
  context_->timeInc(1);

  // transfers at this edge
  if (ar_fire) l2_->accept(cycle_, ar_id, ar_addr, ar_len, ar_size, ar_burst, ar_prot);
  if (r_fire) l2_->taken();
  if (ptw_fire) note("walk of page %llx", (unsigned long long)vpn);
  if (ptw_fire) walker_->accept(cycle_, vpn, asid, walk_mode, mode_, previous_mode_, cycle_ < mode_changed_ + 8);
  for (unsigned lane = 0; lane < lane_count; lane++) accept_lane(lanes[lane]);

  // lanes taken at this edge were presented before the redirect of this cycle took effect
  if (out_of_reset) {
    observe_redirect(seen);
    observe_reconfig(seen);
    observe_fetch(seen);
    observe_restart(seen);
    tpf_->edge();
  }
  previous_ = seen;
  if (loop_ && out_of_reset) loop_->edge();
  if (apb_busy_) {
    if (apb_done) {
      apb_busy_ = false;
      if (pslverr != apb_current_.expect_error)
        fail(std::string(pslverr ? "PSLVERR" : "no PSLVERR") + " on register " + std::to_string(apb_current_.address));
      switch (apb_current_.expect_kind) {
        case ApbAccess::active_ctrl:
          apb_current_.expect = ctrl_active_;
          break;
        case ApbAccess::active_mode:
          apb_current_.expect = context_active_ | (mode_.priv << 4) |
                                ((mode_.satp_mode() == 9 ? 2 : mode_.satp_mode() == 8 ? 1 : 0) << 6);
          break;
        case ApbAccess::flush_pending:
          apb_current_.expect = flush_pending_;
          break;
        case ApbAccess::reconf_cycles:
          apb_current_.expect = uint32_t(last_reconfig_);
          break;
        case ApbAccess::change_pending:
          apb_current_.expect = 1;
          apb_current_.expect_mask =
              (ctrl_pending_ != ctrl_active_ || context_pending_ != context_active_ || flush_pending_) ? 1 : 0;
          break;
        default:
          break;
      }
      if (apb_current_.expect_now) apb_current_.expect = apb_current_.expect_now();
      if (apb_current_.check) {
        std::string problem = apb_current_.check(prdata);
        if (!problem.empty()) fail(problem);
      }
      // in machine mode the mode field may name satp or Bare, because no translation is in effect
      if (apb_current_.expect_kind == ApbAccess::active_mode && mode_.priv == 3) apb_current_.expect_mask = 0x3f;
      if (!apb_current_.write && apb_current_.expect_mask && ((prdata ^ apb_current_.expect) & apb_current_.expect_mask)) {
        char text[160];
        std::snprintf(text, sizeof text, "%s reads %08x, expected %08x", apb_current_.what.c_str(), prdata,
                      apb_current_.expect);
        fail(text);
      }
      if (apb_current_.capture_reconfigs && prdata != reconfigs_)
        fail("RECONFIGS reads " + std::to_string(prdata) + " after a dropped serializing commit, expected " +
             std::to_string(reconfigs_));
    } else {
      apb_access_phase_ = true;
    }
  }
  check_history();

  if (!measure_start_cycle_ && arch_ > steps_.size() / 2) {
    measure_start_cycle_ = cycle_;
    measure_start_fires_ = fires_;
  }
  if (!measure_end_cycle_ && arch_ > steps_.size() * 9 / 10) {
    measure_end_cycle_ = cycle_;
    measure_end_fires_ = fires_;
  }
  cycle_++;
}

int Testbench::run() {
  std::string error;
  if (!read_trace(options_.trace, steps_, error)) {
    std::printf("FAIL %s: %s\n", options_.name.c_str(), error.c_str());
    return 1;
  }
  if (!image_.load_elf(options_.elf, error) || !original_.load_elf(options_.elf, error)) {
    std::printf("FAIL %s: %s\n", options_.name.c_str(), error.c_str());
    return 1;
  }
  l2_.reset(new L2Model(image_, random_));
  l2_->latency_min = options_.l2_min;
  l2_->latency_max = options_.l2_max;
  l2_->miss_min = options_.l2_miss_min >= 0 ? unsigned(options_.l2_miss_min) : options_.l2_min;
  l2_->miss_max = options_.l2_miss_max >= 0 ? unsigned(options_.l2_miss_max) : options_.l2_max;
  l2_->lines.capacity = options_.l2_lines;
  l2_->interleave = options_.l2_interleave;
  l2_->first_beats = options_.l2_first_beats;
  l2_->beat_per_mille = options_.beat_rate;
  hint_port_.reset(new HintPort(options_.seed));
  hint_port_->ready_per_mille = options_.hint_ready;
  hint_port_->holds = options_.hint_holds;
  tpf_.reset(new TpfCheck(*this));
  walker_.reset(new WalkerModel(image_, random_));
  walker_->latency_min = options_.walk_min;
  walker_->latency_max = options_.walk_max;
  walker_->faults_to_inject = options_.walk_faults;
  if (directed()) directed_setup();
  if (options_.refetch_traps || options_.chain_check || options_.younger_full || options_.top_code) {
    full_.reset(new FullAddressCheck(*this));
    error = full_->prepare();
    if (!error.empty()) {
      std::printf("FAIL %s: %s\n", options_.name.c_str(), error.c_str());
      return 1;
    }
  }
  for (unsigned i = 0; options_.refetch_fault; i++) {
    uint64_t address = image_.symbol("refetch_fault_" + std::to_string(i));
    if (!address) break;
    FaultTarget target;
    target.physical = address;
    fault_targets_.push_back(target);
  }
  if (options_.refetch_fault && fault_targets_.empty()) {
    std::printf("FAIL %s: the program marks no refetch_fault_ instruction\n", options_.name.c_str());
    return 1;
  }
  if (options_.owners) {
    for (const Step &step : steps_) {
      if (step.trap || step.mode.satp_mode() == 0) continue;
      std::printf("FAIL %s: owner changes need a program that runs untranslated\n", options_.name.c_str());
      return 1;
    }
  }
  ModelConfig config;
  config.ftq_entries = options_.ftq_entries;
  config.ras_entries = options_.ras_entries;
  config.check_returns = true;
  model_.reset(new FetchModel(config));

  // a falling reset edge before the first clock clears every flop before it is sampled; the first evaluation
  // only settles the random initial state, so the edge comes after it
  dut_->clk = 0;
  dut_->rst_n = 1;
  dut_->eval();
  context_->timeInc(1);
  dut_->eval();
  probes_ready();
  hard_reset(5);

  // error lines are chosen among the lines the program executes
  for (unsigned i = 0; i < options_.axi_errors && !steps_.empty(); i++) {
    const Step &step = steps_[random_.range(0, steps_.size() - 1)];
    Translation where = translate(image_, step.mode, step.pc);
    if (where.ok) l2_->error_lines[where.physical & ~63ull] = 1;
  }

  uint64_t limit = options_.max_cycles;
  size_t setup_errors = errors_.size();
  while (cycle_ < limit && (errors_.size() <= setup_errors || (options_.keep_going && errors_.size() < 20))) {
    if (next_reset_ < options_.resets.size() && cycle_ >= options_.resets[next_reset_]) {
      next_reset_++;
      hard_reset(random_.range(1, 6));
      continue;
    }
    if (tpf_->want_reset()) {
      hard_reset(random_.range(1, 6));
      continue;
    }
    drive();
    sample_and_clock();
    if (context_->gotError() || context_->gotFinish()) {
      fail("an assertion failed or the simulation stopped (message above)");
      break;
    }
    if (trace_done_ && blocks_.empty() && !ser_.active && (!loop_ || loop_->finished()) &&
        (!status_ || status_->finished()) && tpf_->finished()) {
      // the compared kernel runs again from reset with the prefetcher on
      if (tpf_->another_phase()) {
        hard_reset(5);
        continue;
      }
      if (gain_ && gain_->next()) continue;
      break;
    }
    if (cycle_ - last_progress_ > options_.watchdog) {
      fail("watchdog: nothing committed for " + std::to_string(options_.watchdog) + " cycles (" +
           std::to_string(committed_) + " of " + std::to_string(steps_.size()) + " trace steps committed)");
      break;
    }
  }
  if (errors_.empty() && !(trace_done_ && blocks_.empty()) && !options_.partial)
    fail("run ended after " + std::to_string(cycle_) + " cycles before the trace was committed");
  if (options_.refetch_fault) {
    unsigned done = 0;
    unsigned retries = 0;
    for (const FaultTarget &target : fault_targets_) {
      done += target.state == FaultTarget::done;
      retries += target.retries;
    }
    if (done != fault_targets_.size())
      fail(std::to_string(done) + " of " + std::to_string(fault_targets_.size()) +
           " marked instructions were refetched into a forced fault, " + std::to_string(retries) +
           " refetches found the page still in the ITLB");
  }
  if (options_.refetch_mispredicted && !refetches_after_mispredict_) fail("no mispredict was followed by a refetch");
  if (options_.owners && !btb_on_hits_) fail("gm_btb_hit_p0 was never seen high, so the probe shows nothing");
  if (options_.owners && owners_seen_.size() < kOwners)
    fail("only " + std::to_string(owners_seen_.size()) + " of " + std::to_string(kOwners) + " owners were active");
  for (const std::string &message : l2_->errors) fail("L2: " + message);
  for (const std::string &message : walker_->errors) fail("walker: " + message);
  report();
#if VM_COVERAGE
  context_->coveragep()->write(options_.coverage_file.c_str());
#endif
  return errors_.empty() ? 0 : 1;
}

void Testbench::report() {
  char figure[2400] = "";
  bool target_met = true;

  if (options_.measure == "bandwidth") {
    uint64_t cycles = measure_end_cycle_ - measure_start_cycle_;
    double rate = cycles ? double(measure_end_fires_ - measure_start_fires_) / double(cycles) : 0;
    std::string error;
    std::vector<ArchBlock> blocks = partition(steps_, false, error);
    uint64_t instructions = 0;
    for (const Step &step : steps_) instructions += !step.trap;
    double per_block = blocks.empty() ? 0 : double(instructions) / double(blocks.size());
    std::snprintf(figure, sizeof figure,
                  "%.3f blocks per cycle at the cache (target %.2f) on a kernel of %.2f instructions per block", rate,
                  options_.target, per_block);
    target_met = rate >= options_.target;
  } else if (options_.measure == "restart" && options_.inject.empty()) {
    std::string text = restart_report(target_met);
    std::snprintf(figure, sizeof figure, "%s", text.c_str());
  } else if (options_.measure == "span") {
    std::string text = span_report(target_met);
    std::snprintf(figure, sizeof figure, "%s", text.c_str());
  } else if (options_.measure == "prefetch") {
    uint64_t span = last_fire_cycle_ >= first_fire_cycle_ ? last_fire_cycle_ - first_fire_cycle_ + 1 : 0;
    uint64_t stalls = span - std::min(span, measured_fires_);
    std::snprintf(figure, sizeof figure, "%llu stall cycles at the cache over %llu blocks with prefetch %s",
                  (unsigned long long)stalls, (unsigned long long)measured_fires_,
                  options_.prefetch_off ? "disabled" : "enabled");
    target_met = measured_fires_ > 0;
  } else if (options_.measure == "reconfig") {
    std::snprintf(figure, sizeof figure, "%s", reconfig_report(target_met).c_str());
  }

  if (options_.owners && !figure[0])
    std::snprintf(figure, sizeof figure,
                  "%llu owner switches over %zu owners, %llu enable changes, %llu table flushes, %llu taken predictions "
                  "checked against their owner; BTB_EN clear for %llu cycles with %llu of %llu direct transfers "
                  "predicted taken, IJP_EN clear with %llu of %llu indirect transfers given a target, RAS_EN clear "
                  "with %llu of %llu returns predicted",
                  (unsigned long long)owner_switches_, owners_seen_.size(), (unsigned long long)enable_changes_,
                  (unsigned long long)table_flushes_, (unsigned long long)owner_checked_,
                  (unsigned long long)btb_off_cycles_, (unsigned long long)btb_off_taken_,
                  (unsigned long long)btb_off_transfers_, (unsigned long long)ijp_off_taken_,
                  (unsigned long long)ijp_off_indirect_, (unsigned long long)ras_off_taken_,
                  (unsigned long long)ras_off_returns_);
  // bounds on mispredicts after warm-up, by kind of the mispredicted instruction
  if (!options_.bounds.empty()) {
    std::string counts;
    for (const auto &bound : options_.bounds) {
      auto found = late_mispredicts_.find(bound.first);
      uint64_t count = found == late_mispredicts_.end() ? 0 : found->second;
      counts += std::string(counts.empty() ? "" : ", ") + bound.first + " " + std::to_string(count) + " (bound " +
                std::to_string(bound.second) + ")";
      if (count > bound.second) target_met = false;
    }
    if (options_.warmup >= steps_.size()) {
      fail("warm-up of " + std::to_string(options_.warmup) + " steps is not shorter than the trace of " +
           std::to_string(steps_.size()));
      target_met = false;
    }
    std::snprintf(figure, sizeof figure, "after step %llu: %s", (unsigned long long)options_.warmup, counts.c_str());
  }

  // returns that find the count at zero, by the filled state the model knows
  const FetchModel::ReturnChecks &returns = model_->return_checks();
  if (options_.min_filled_returns || options_.min_empty_returns) {
    size_t used = std::strlen(figure);
    std::snprintf(figure + used, sizeof figure - used,
                  "%s%llu returns checked at count zero on a filled stack (at least %u), %llu on a stack known not to "
                  "have filled (at least %u)",
                  used ? "; " : "", (unsigned long long)returns.filled_empty, options_.min_filled_returns,
                  (unsigned long long)returns.empty, options_.min_empty_returns);
    if (returns.filled_empty < options_.min_filled_returns || returns.empty < options_.min_empty_returns)
      target_met = false;
  }

  if (options_.age_test & 16) {
    std::snprintf(figure, sizeof figure, "%llu younger serializing commits presented in the cycle a redirect is applied",
                  (unsigned long long)younger_serializing_);
    if (!younger_serializing_) fail("no younger serializing commit was presented");
  }

  for (int part = 0; part < 5; part++) {
    std::string added;
    if (part == 0 && !options_.window_check.empty()) added = window_report(target_met);
    if (part == 1 && options_.successor_gap) added = successor_report(target_met);
    if (part == 2 && options_.order_test) added = order_report(target_met);
    if (part == 3 && finding_rows()) added = finding_report(target_met);
    if (part == 4 && options_.commit_meet) added = meet_report(target_met);
    if (added.empty()) continue;
    size_t used = std::strlen(figure);
    std::snprintf(figure + used, sizeof figure - used, "%s%s", used ? "; " : "", added.c_str());
  }

  if (directed()) {
    std::string text = figure;
    directed_report(text, target_met);
    std::snprintf(figure, sizeof figure, "%s", text.c_str());
  }
  if (loop_) {
    std::string text = figure;
    loop_->report(text, target_met);
    std::snprintf(figure, sizeof figure, "%s", text.c_str());
  }
  {
    std::string text = figure;
    tpf_->report(text, target_met);
    std::snprintf(figure, sizeof figure, "%s", text.c_str());
  }
  if (full_) {
    std::string text = figure;
    full_->report(text, target_met);
    std::snprintf(figure, sizeof figure, "%s", text.c_str());
  }

  for (int part = 0; part < 3; part++) {
    std::string text = figure;
    if (part == 0 && status_) status_->report(text, target_met);
    if (part == 1 && gain_) gain_->report(text, target_met);
    if (part == 2) holds_->report(text, target_met);
    std::snprintf(figure, sizeof figure, "%s", text.c_str());
  }

  if (errors_.empty() && !target_met) {
    fail(std::string("target missed: ") + figure);
    figure[0] = 0;
  }

  std::string rdr_encoding;
  for (const auto &entry : rdr_kinds_) rdr_encoding += " " + std::to_string(entry.first) + "=" + entry.second;
  double mpki = committed_instructions_ ? 1000.0 * double(conditional_mispredicts_) / double(committed_instructions_) : 0;
  double occupancy = occupancy_samples_ ? double(occupancy_sum_) / double(occupancy_samples_) : 0;
  double queued = occupancy_samples_ ? double(queue_sum_) / double(occupancy_samples_) : 0;
  std::fprintf(stderr,
               "%s: %llu cycles, %llu committed, %llu on path, %llu wrong path, %llu fetches, %llu redirects "
               "(%llu internal), %llu history checks (%llu dropped, %llu stack tops the model cannot know), %llu L2 bursts, "
               "%llu walks, redirect kinds:%s, "
               "%llu instructions, %llu conditional branches, %llu conditional mispredicts (%llu with a wrong target), "
               "conditional MPKI %.3f, %.1f blocks in flight and %.1f training records queued at commit, %llu training records dropped, %llu taken by "
               "the conditional predictor\n",
               options_.name.c_str(), (unsigned long long)cycle_, (unsigned long long)committed_,
               (unsigned long long)on_path_, (unsigned long long)wrong_path_, (unsigned long long)fires_,
               (unsigned long long)redirects_seen_, (unsigned long long)misfetches_seen_,
               (unsigned long long)history_checked_, (unsigned long long)history_dropped_,
               (unsigned long long)stack_tops_unknown_,
               (unsigned long long)l2_->requests, (unsigned long long)walker_->walks, rdr_encoding.c_str(),
               (unsigned long long)committed_instructions_, (unsigned long long)committed_conditionals_,
               (unsigned long long)conditional_mispredicts_, (unsigned long long)conditional_wrong_target_, mpki,
               occupancy, queued, (unsigned long long)training_drops_, (unsigned long long)cbp_trainings_);
  std::fprintf(stderr,
               "%s: returns checked against the stack: %llu with entries, %llu at count zero after filling, %llu "
               "at count zero before filling, %llu at count zero that may have filled, %llu targets compared with "
               "the top\n",
               options_.name.c_str(), (unsigned long long)returns.with_entries,
               (unsigned long long)returns.filled_empty, (unsigned long long)returns.empty,
               (unsigned long long)returns.unknown, (unsigned long long)returns.targets);
  double own = committed_instructions_ ? 1000.0 * double(cbp_wrong_slots_) / double(committed_instructions_) : 0;
  std::fprintf(stderr,
               "%s: %llu trained slots with a wrong direction from the conditional predictor, its own MPKI %.3f\n",
               options_.name.c_str(), (unsigned long long)cbp_wrong_slots_, own);
  std::fprintf(stderr,
               "%s: training drops by consumer: conditional %llu, BTB %llu, indirect %llu, decode %llu, loop %s; "
               "by conditional table: t0 %llu, t1 %llu, t2 %llu, t3 %llu, bimodal %llu\n",
               options_.name.c_str(), (unsigned long long)consumer_drops_[0], (unsigned long long)consumer_drops_[1],
               (unsigned long long)consumer_drops_[2], (unsigned long long)consumer_drops_[3],
               queue_reads_.width() / std::max(1u, queue_head_.width()) >= 5
                   ? std::to_string(consumer_drops_[4]).c_str()
                   : "not counted (no fifth read pointer)",
               (unsigned long long)cbp_table_drops_[0], (unsigned long long)cbp_table_drops_[1],
               (unsigned long long)cbp_table_drops_[2], (unsigned long long)cbp_table_drops_[3],
               (unsigned long long)cbp_table_drops_[4]);
  std::fprintf(stderr,
               "%s: BTB training: %llu records, %llu own-entry operations (%llu with a target check, %llu on a "
               "miss), %llu predecessor operations, %llu cycles with a record held\n",
               options_.name.c_str(), (unsigned long long)btb_records_, (unsigned long long)btb_own_ops_,
               (unsigned long long)btb_target_checks_, (unsigned long long)btb_misses_,
               (unsigned long long)btb_predecessor_ops_, (unsigned long long)btb_busy_cycles_);
  std::fprintf(stderr,
               "%s: address generation: %llu blocks, %llu without an entry, %llu without decode information, "
               "%llu conditional slots predicted taken and not followed\n",
               options_.name.c_str(), (unsigned long long)iag_blocks_, (unsigned long long)iag_no_entry_blocks_,
               (unsigned long long)iag_no_dinfo_blocks_, (unsigned long long)iag_ignored_taken_);
  for (size_t i = 1; i < errors_.size(); i++) std::fprintf(stderr, "  %s\n", errors_[i].c_str());
  std::fflush(stderr);

  if (errors_.empty())
    std::printf("PASS %s%s%s\n", options_.name.c_str(), figure[0] ? ": " : "", figure);
  else
    std::printf("FAIL %s: %s%s%s%s\n", options_.name.c_str(), errors_.front().c_str(),
                errors_.size() > 1 ? " (and more)" : "", figure[0] ? "; " : "", figure);
}

void Testbench::note(const char *format, ...) {
  if (!options_.verbose) return;
  std::fprintf(stderr, "%8llu ", (unsigned long long)cycle_);
  va_list arguments;
  va_start(arguments, format);
  std::vfprintf(stderr, format, arguments);
  va_end(arguments);
  std::fputc('\n', stderr);
}

bool parse(int argc, char **argv, Options &options) {
  for (int i = 1; i < argc; i++) {
    std::string key = argv[i];
    if (key.rfind("+", 0) == 0) continue;
    if (key == "--policy-changes") {
      options.policy_changes = true;
      continue;
    }
    if (key == "--stack-clears") {
      options.stack_clears = true;
      continue;
    }
    if (key == "--partition") {
      options.partition = true;
      continue;
    }
    if (key == "--refetch-straddle") {
      options.refetch_straddle = true;
      continue;
    }
    if (key == "--verbose") {
      options.verbose = true;
      continue;
    }
    if (key == "--assertions-off") {
      options.assertions_off = true;
      continue;
    }
    if (key == "--zero-init") {
      options.zero_init = true;
      continue;
    }
    if (key == "--skip-history") {
      options.skip_history = true;
      continue;
    }
    if (key == "--keep-going") {
      options.keep_going = true;
      continue;
    }
    if (key == "--partial") {
      options.partial = true;
      continue;
    }
    if (key == "--fresh-owner") {
      options.fresh_owner = true;
      continue;
    }
    if (key == "--younger-resolve") {
      options.younger_resolve = true;
      continue;
    }
    if (key == "--redirect-pair") {
      options.redirect_pair = true;
      continue;
    }
    if (key == "--full-ftq") {
      options.full_ftq = true;
      continue;
    }
    if (key == "--full-ftq-head") {
      options.full_ftq = true;
      options.full_ftq_head = true;
      continue;
    }
    if (key == "--entry-check") {
      options.entry_check = true;
      continue;
    }
    if (key == "--no-warm-misfetch") {
      options.no_warm_misfetch = true;
      continue;
    }
    if (key == "--successor-gap") {
      options.successor_gap = true;
      continue;
    }
    if (key == "--owners") {
      options.owners = true;
      continue;
    }
    if (key == "--prefetch-off") {
      options.prefetch_off = true;
      continue;
    }
    if (key == "--loop-check") {
      options.loop_check = true;
      continue;
    }
    if (key == "--lp-off") {
      options.lp_off = true;
      continue;
    }
    if (key == "--ctrl-rewrite") {
      options.ctrl_rewrite = true;
      continue;
    }
    if (key == "--lp-changes") {
      options.lp_changes = true;
      continue;
    }
    if (key == "--lp-partition") {
      options.lp_partition = true;
      continue;
    }
    if (key == "--lp-flush-phase") {
      options.lp_flush_phase = true;
      continue;
    }
    if (key == "--lp-no-bypass") {
      options.lp_no_bypass = true;
      continue;
    }
    if (key == "--loop-no-reads") {
      options.loop_no_reads = true;
      continue;
    }
    if (key == "--l2-interleave") {
      options.l2_interleave = true;
      continue;
    }
    if (key == "--l2-first-beats") {
      options.l2_first_beats = true;
      continue;
    }
    if (key == "--tpf-off") {
      options.tpf_off = true;
      continue;
    }
    if (key == "--tpf-compare") {
      options.tpf_compare = true;
      continue;
    }
    if (key == "--tpf-check") {
      options.tpf_check = true;
      continue;
    }
    if (key == "--tpf-no-drops") {
      options.tpf_no_drops = true;
      continue;
    }
    if (key == "--tpf-drop-count") {
      options.tpf_drop_count = true;
      continue;
    }
    if (key == "--loop-wrong-check") {
      options.loop_wrong_check = true;
      continue;
    }
    if (key == "--refetch-traps") {
      options.refetch_traps = true;
      continue;
    }
    if (key == "--chain-check") {
      options.chain_check = true;
      continue;
    }
    if (key == "--top-code") {
      options.top_code = true;
      continue;
    }
    if (i + 1 >= argc) return false;
    std::string value = argv[++i];
    if (key == "--name") options.name = value;
    else if (key == "--elf") options.elf = value;
    else if (key == "--trace") options.trace = value;
    else if (key == "--seed") options.seed = std::stoull(value);
    else if (key == "--ftq") options.ftq_entries = std::stoul(value);
    else if (key == "--ras") options.ras_entries = std::stoul(value);
    else if (key == "--btb") options.btb_entries = std::stoul(value);
    else if (key == "--ways") options.cache_ways = std::stoul(value);
    else if (key == "--max-cycles") options.max_cycles = std::stoull(value);
    else if (key == "--watchdog") options.watchdog = std::stoull(value);
    else if (key == "--stall") options.stall = std::stoul(value);
    else if (key == "--resolve-delay") options.resolve_delay = std::stoul(value);
    else if (key == "--commit-delay") options.commit_delay = std::stoul(value);
    else if (key == "--refetch") options.refetch = std::stoul(value);
    else if (key == "--apb-changes") options.apb_changes = std::stoul(value);
    else if (key == "--axi-errors") options.axi_errors = std::stoul(value);
    else if (key == "--walk-faults") options.walk_faults = std::stoul(value);
    else if (key == "--refetch-mispredicted") options.refetch_mispredicted = std::stoul(value);
    else if (key == "--refetch-fault") options.refetch_fault = std::stoul(value);
    else if (key == "--l2-lines") options.l2_lines = std::stoul(value);
    else if (key == "--beat-rate") options.beat_rate = std::stoul(value);
    else if (key == "--hint-ready") options.hint_ready = std::stoul(value);
    else if (key == "--tpf-case") options.tpf_case = value;
    else if (key == "--tpf-need") options.tpf_need.push_back(value);
    else if (key == "--hint-hold") {
      size_t comma = value.find(',');
      if (comma == std::string::npos) return false;
      options.hint_holds.push_back({std::stoull(value.substr(0, comma)), std::stoull(value.substr(comma + 1))});
    } else if (key == "--l2-miss-latency") {
      size_t comma = value.find(',');
      if (comma == std::string::npos) return false;
      options.l2_miss_min = std::stoi(value.substr(0, comma));
      options.l2_miss_max = std::stoi(value.substr(comma + 1));
    } else if (key == "--l2-latency") {
      size_t comma = value.find(',');
      options.l2_min = std::stoul(value.substr(0, comma));
      options.l2_max = std::stoul(value.substr(comma + 1));
    } else if (key == "--walk-latency") {
      size_t comma = value.find(',');
      options.walk_min = std::stoul(value.substr(0, comma));
      options.walk_max = std::stoul(value.substr(comma + 1));
    } else if (key == "--age-test") options.age_test = std::stoul(value);
    else if (key == "--commit-hold") options.commit_hold = std::stoul(value);
    else if (key == "--coverage-file") options.coverage_file = value;
    else if (key == "--reset-at") options.resets.push_back(std::stoull(value));
    else if (key == "--measure") options.measure = value;
    else if (key == "--target") options.target = std::stod(value);
    else if (key == "--inject") {
      size_t start = 0;
      while (start <= value.size()) {
        size_t comma = value.find(',', start);
        std::string kind = value.substr(start, comma == std::string::npos ? std::string::npos : comma - start);
        if (kind != "taken" && kind != "nottaken" && kind != "refetch" && kind != "serialize") return false;
        options.inject.push_back(kind);
        if (comma == std::string::npos) break;
        start = comma + 1;
      }
    } else if (key == "--inject-rate") options.inject_rate = std::stoul(value);
    else if (key == "--streaming") options.streaming = std::stoul(value);
    else if (key == "--misfetch-race") options.misfetch_race = std::stoul(value);
    // the option keeps the name of the rows that counted BTB tag corrections in the same windows
    else if (key == "--tag-fixes") {
      if (value != "warm" && value != "redirect") return false;
      options.window_check = value;
    } else if (key == "--order-test") options.order_test = std::stoul(value);
    else if (key == "--held-misfetch") options.held_misfetch = std::stoul(value);
    else if (key == "--misfetch-then-older") options.misfetch_then_older = std::stoul(value);
    else if (key == "--min-hold-first") options.min_hold_first = std::stoul(value);
    else if (key == "--x-redirect") options.x_redirect = std::stoul(value);
    else if (key == "--return-x") options.return_x = std::stoul(value);
    else if (key == "--trap-owner-flush") options.trap_owner_flush = std::stoul(value);
    else if (key == "--trap-owner-disable") options.trap_owner_disable = std::stoul(value);
    else if (key == "--misfetch-moved") options.misfetch_moved = std::stoul(value);
    else if (key == "--held-loop-hits") options.held_loop_hits = std::stoul(value);
    else if (key == "--return-mispredict-x") options.return_mispredict_x = std::stoul(value);
    else if (key == "--min-both-ways") options.min_both_ways = std::stoul(value);
    else if (key == "--min-injections") options.min_injections = std::stoul(value);
    else if (key == "--min-filled-returns") options.min_filled_returns = std::stoul(value);
    else if (key == "--min-empty-returns") options.min_empty_returns = std::stoul(value);
    else if (key == "--warmup") options.warmup = std::stoull(value);
    else if (key == "--warm-rounds") options.warm_rounds = std::stoul(value);
    else if (key == "--loop-exits") options.loop_exits = std::stoi(value);
    else if (key == "--loop-need") options.loop_need.push_back(value);
    else if (key == "--loop-train-delay") options.loop_train_delay = std::stoul(value);
    else if (key == "--lp-status") options.lp_status = std::stoul(value);
    else if (key == "--flush-runs") options.flush_runs = std::stoul(value, nullptr, 0);
    else if (key == "--lp-status-timed") options.lp_status_timed = std::stoul(value);
    else if (key == "--younger-full") options.younger_full = std::stoul(value);
    else if (key == "--commit-meet") options.commit_meet = std::stoul(value);
    else if (key == "--loop-dump") options.loop_dump = value;
    else if (key == "--ser-hold") {
      size_t comma = value.find(',');
      if (comma == std::string::npos) return false;
      options.ser_hold_min = std::stoul(value.substr(0, comma));
      options.ser_hold_max = std::stoul(value.substr(comma + 1));
      if (!options.ser_hold_max || options.ser_hold_min > options.ser_hold_max) return false;
    } else if (key == "--min-held-misfetches") options.min_held_misfetches = std::stoul(value);
    else if (key == "--run-flush") options.run_flush = uint32_t(std::stoul(value, nullptr, 0));
    else if (key == "--run-flush-from") options.run_flush_from = std::stoul(value);
    else if (key == "--reset-ser") {
      if (value != "last" && value != "all") return false;
      options.reset_ser = value;
    } else if (key == "--ser-context") {
      options.ser_context = std::stoul(value);
      if (options.ser_context < 1 || options.ser_context > 15) return false;
    }
    else if (key == "--loop-misfetch-lookup") options.loop_misfetch_lookup = std::stoul(value) != 0;
    else if (key == "--lp-gain") {
      for (size_t start = 0; start <= value.size();) {
        size_t comma = value.find(',', start);
        options.lp_gain.push_back(value.substr(start, comma == std::string::npos ? std::string::npos : comma - start));
        if (comma == std::string::npos) break;
        start = comma + 1;
      }
    }
    else if (key == "--bound") {
      size_t equals = value.find('=');
      if (equals == std::string::npos) return false;
      options.bounds[value.substr(0, equals)] = std::stoull(value.substr(equals + 1));
    }
    else return false;
  }
  // both hold the block of the instruction they refetch
  if (options.refetch_traps && options.younger_full) return false;
  return !options.elf.empty() && !options.trace.empty();
}

}  // namespace gm

namespace gm {
int run_directed(int argc, char **argv);
int run_meet(int argc, char **argv);
}

int main(int argc, char **argv) {
  // a directed case drives the ports on its own, without a program trace
  for (int i = 1; i < argc; i++) {
    if (std::string(argv[i]) == "--directed") return gm::run_directed(argc, argv);
    if (std::string(argv[i]) == "--meet") return gm::run_meet(argc, argv);
  }
  gm::Options options;
  if (!gm::parse(argc, argv, options)) {
    std::printf("FAIL %s: bad arguments\n", options.name.c_str());
    return 2;
  }
  gm::Testbench testbench(options);
  return testbench.run();
}
