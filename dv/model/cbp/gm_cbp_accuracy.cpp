#include <array>
#include <cstdio>
#include <deque>
#include <string>
#include <vector>

#include "gm_cbp_model.h"
#include "gm_lp_model.h"
#include "gm_refmodel.h"
#include "gm_rv.h"
#include "gm_trace.h"

using namespace gm;

namespace {

constexpr unsigned kHistoryKept = 600;

struct Options {
  std::string name = "accuracy";
  std::string trace;
  std::string elf;
  unsigned delay = 16;
  bool ahead = false;
  bool loop = true;
  bool loop_turn = true;
  LpConfig::AgeRule loop_age = LpConfig::age_unconfident;
  unsigned loop_age_period = 4;
  std::string step_dump;
};

unsigned slot_type(Cti cti) {
  switch (cti) {
    case Cti::cond: return 0;
    case Cti::jump: return 1;
    case Cti::call: return 2;
    case Cti::ret: return 3;
    case Cti::ijmp: return 4;
    case Cti::icall: return 5;
    default: return 7;
  }
}

uint32_t slot_field(Cti cti, unsigned offset) { return (1u << 7) | (slot_type(cti) << 4) | (offset & 15); }

bool parse(int argc, char **argv, Options &options) {
  for (int i = 1; i < argc; i++) {
    std::string key = argv[i];
    if (key == "--ahead") {
      options.ahead = true;
      continue;
    }
    if (key == "--cur-whole") {
      cbp_indexing().cur_whole = true;
      continue;
    }
    if (i + 1 >= argc) return false;
    std::string value = argv[++i];
    if (key == "--name") options.name = value;
    else if (key == "--trace") options.trace = value;
    else if (key == "--elf") options.elf = value;
    else if (key == "--delay") options.delay = std::stoul(value);
    else if (key == "--step-dump") options.step_dump = value;
    else if (key == "--loop") options.loop = std::stoul(value) != 0;
    else if (key == "--loop-turn") options.loop_turn = std::stoul(value) != 0;
    else if (key == "--loop-age") {
      if (value == "all") options.loop_age = LpConfig::age_all;
      else if (value == "unconfident") options.loop_age = LpConfig::age_unconfident;
      else if (value.rfind("period", 0) == 0 && value.size() > 6) {
        options.loop_age = LpConfig::age_period_all;
        options.loop_age_period = std::stoul(value.substr(6));
      } else return false;
    }
    else if (key == "--fly-terms") cbp_indexing().fly_terms = std::stoul(value);
    else if (key == "--fly-shift") cbp_indexing().fly_shift = std::stoi(value);
    else if (key == "--path3") cbp_indexing().path3_bits = std::stoul(value);
    else if (key == "--path2") cbp_indexing().path2_bits = std::stoul(value);
    else if (key == "--cur-terms") cbp_indexing().cur_terms = std::stoul(value);
    else if (key == "--cur0") cbp_indexing().cur0_pos = std::stoul(value);
    else if (key == "--cur1") cbp_indexing().cur1_pos = std::stoul(value);
    else if (key == "--cur-step") cbp_indexing().cur_step = std::stoul(value);
    else if (key == "--offsets") {
      if (std::sscanf(value.c_str(), "%d,%d,%d,%d", &cbp_indexing().length_offset[0],
                      &cbp_indexing().length_offset[1], &cbp_indexing().length_offset[2],
                      &cbp_indexing().length_offset[3]) != 4)
        return false;
    } else if (key == "--reference-lengths") {
      if (std::sscanf(value.c_str(), "%d,%d,%d,%d", &cbp_indexing().reference_length[0],
                      &cbp_indexing().reference_length[1], &cbp_indexing().reference_length[2],
                      &cbp_indexing().reference_length[3]) != 4)
        return false;
    } else if (key == "--folds") {
      if (std::sscanf(value.c_str(), "%u,%u,%u", &cbp_indexing().fold_w[0], &cbp_indexing().fold_w[1],
                      &cbp_indexing().fold_w[2]) != 3)
        return false;
    }
    else return false;
  }
  return !options.trace.empty() && !options.elf.empty();
}

}  // namespace

int main(int argc, char **argv) {
  Options options;
  if (!parse(argc, argv, options)) {
    std::printf("FAIL %s: bad arguments\n", options.name.c_str());
    return 2;
  }

  // the image is loaded only to reject a trace that does not belong to the program
  Image image;
  std::string error;
  std::vector<Step> steps;
  if (!image.load_elf(options.elf, error) || !read_trace(options.trace, steps, error)) {
    std::printf("FAIL %s: %s\n", options.name.c_str(), error.c_str());
    return 1;
  }
  for (const Step &step : steps) {
    if (step.trap) continue;
    Translation where = translate(image, step.mode, step.pc);
    if (where.ok && image.read16(where.physical) != uint16_t(step.bits)) {
      std::printf("FAIL %s: trace bits at %llx differ from the program\n", options.name.c_str(),
                  (unsigned long long)step.pc);
      return 1;
    }
  }

  std::vector<ArchBlock> blocks = partition(steps, false, error);

  if (!error.empty()) {
    std::printf("FAIL %s: %s\n", options.name.c_str(), error.c_str());
    return 1;
  }

  CbpModel model(!options.ahead);
  CbpConfig config;
  std::deque<uint8_t> history;
  std::deque<CbpRecord> pending;
  uint64_t instructions = 0;
  uint64_t conditionals = 0;
  uint64_t mispredicts = 0;
  uint64_t cbp_mispredicts = 0;
  LpConfig loop_config;
  loop_config.enable = options.loop;
  loop_config.turn = options.loop_turn;
  loop_config.age_rule = options.loop_age;
  loop_config.age_period = options.loop_age_period;
  LpRunner loop(options.ahead, options.delay);
  FILE *dump = options.step_dump.empty() ? nullptr : std::fopen(options.step_dump.c_str(), "w");

  for (const Step &step : steps) instructions += !step.trap;

  std::vector<std::array<CbpFold, kTables>> folds;
  for (size_t k = 0; k < blocks.size(); k++) {
    const ArchBlock &block = blocks[k];
    folds.push_back(cbp_fold_history(history, options.ahead));
    CbpMeta meta;
    if (!options.ahead) {
      meta = model.predict_plain(block.start, folds[k], config);
    } else if (k >= 4) {
      // the hardware lookup for B(k) starts from B(k-4) and the history before it, and the
      // starts of B(k-3) to B(k) pick the column; the first blocks after reset have no prediction
      const uint64_t flying[4] = {blocks[k - 3].start, blocks[k - 2].start, blocks[k - 1].start, block.start};
      meta = model.predict(blocks[k - 4].start, folds[k - 4], flying, config);
    }

    // slots and outcomes of the block as the default policy fills them
    CbpRecord record;
    record.owner = config.owner;
    record.pdiv = true;
    record.meta = meta;
    unsigned ctis = 0;
    std::array<LpSlot, 2> loop_slot{};
    std::array<size_t, 2> slot_step{};
    std::vector<uint8_t> outcomes;
    for (size_t i = block.first_step; i < block.first_step + block.instructions; i++) {
      Insn insn = decode(steps[i].bits);
      if (!is_cti(insn.cti)) continue;
      uint64_t next = steps[i].pc + insn.length;
      bool taken = i + 1 < steps.size() && steps[i + 1].pc != next;
      unsigned slot = (ctis == 0 && insn.cti == Cti::cond) ? 0 : 1;
      unsigned offset = unsigned((next - 2 - block.start) / 2);
      ctis++;
      record.pdi |= slot_field(insn.cti, offset) << (8 * slot);
      record.rvalid |= 1u << slot;
      record.rtaken |= unsigned(taken) << slot;
      loop_slot[slot] = LpSlot{insn.cti == Cti::cond, next - 2, offset, unsigned(taken)};
      slot_step[slot] = i;
      if (insn.cti != Cti::cond) continue;
      conditionals++;
      outcomes.push_back(taken);
    }

    // the loop predictor overrides the directions of the slots it is confident about
    unsigned predicted = loop.block(loop_slot, meta.taken, loop_config);
    for (unsigned slot = 0; slot < 2; slot++) {
      if (!loop_slot[slot].cond) continue;
      cbp_mispredicts += ((meta.taken >> slot) & 1) != loop_slot[slot].taken;
      mispredicts += ((predicted >> slot) & 1) != loop_slot[slot].taken;
      // per conditional step: conditional predictor, final direction, outcome, and the loop lookup
      if (dump) {
        const LpSlotMeta &seen = loop.last().meta[slot];
        const LpEntry &entry = loop.model().entry(LpModel::set_of(loop_slot[slot].address), seen.way);
        std::fprintf(dump, "%zu %u %u %u %d %d %d %u %u %u\n", slot_step[slot], (meta.taken >> slot) & 1,
                     (predicted >> slot) & 1, loop_slot[slot].taken, seen.hit, seen.over, seen.hit && entry.synced,
                     seen.hit ? entry.conf : 0, seen.count, seen.hit ? entry.trip : 0);
      }
    }

    for (uint8_t outcome : outcomes) history.push_front(outcome);
    while (history.size() > kHistoryKept) history.pop_back();

    // training reaches the tables a fixed number of blocks after the prediction, as commit does
    pending.push_back(record);
    if (pending.size() > options.delay) {
      model.train_now(pending.front(), config);
      pending.pop_front();
    }
  }

  if (dump) std::fclose(dump);
  double mpki = instructions ? 1000.0 * double(mispredicts) / double(instructions) : 0;
  double cbp_mpki = instructions ? 1000.0 * double(cbp_mispredicts) / double(instructions) : 0;
  const LpModel::Counts &lp = loop.model().counts();
  std::printf("%s: loop predictor %s, %llu overrides (%llu wrong), %llu entries allocated, %llu allocations refused, "
              "%llu trainings, %llu on a replaced entry, %llu turned, %llu desynced, %llu useful entries evicted; without it %llu mispredicts, MPKI %.3f without the loop "
              "predictor\n",
              options.name.c_str(), options.loop ? "enabled" : "disabled", (unsigned long long)lp.overrides,
              (unsigned long long)lp.wrong, (unsigned long long)lp.allocations, (unsigned long long)lp.refused,
              (unsigned long long)lp.trained, (unsigned long long)lp.stale, (unsigned long long)lp.turned,
              (unsigned long long)lp.desynced, (unsigned long long)lp.evicted_useful,
              (unsigned long long)cbp_mispredicts,
              cbp_mpki);
  std::printf("PASS %s: %llu instructions, %llu blocks, %llu conditional branches, %llu conditional mispredicts, "
              "conditional MPKI %.3f, training delay %u blocks%s\n",
              options.name.c_str(), (unsigned long long)instructions, (unsigned long long)blocks.size(),
              (unsigned long long)conditionals, (unsigned long long)mispredicts, mpki, options.delay,
              options.ahead ? ", ahead indexing" : "");
  return 0;
}
