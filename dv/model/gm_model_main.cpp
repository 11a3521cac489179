#include <cstdio>
#include <cstring>
#include <string>
#include <vector>

#include "gm_image.h"
#include "gm_loop_model.h"
#include "gm_refmodel.h"
#include "gm_rv.h"
#include "gm_trace.h"

using namespace gm;

struct Options {
  std::string name = "model";
  std::string elf;
  std::string trace;
  ModelConfig config;
  int loop_warmup = -1;
  unsigned loop_delay = 12;
  bool loop_partition = false;
  bool loop_replace = false;
};

static bool fail(const Options &options, const std::string &reason) {
  std::printf("FAIL %s: %s\n", options.name.c_str(), reason.c_str());
  return false;
}

// deliver the architectural path as a front end with perfect prediction would
static std::string ideal_run(const Options &options, const std::vector<Step> &steps, const std::vector<ArchBlock> &blocks,
                             int corrupt_block, uint64_t &lanes) {
  FetchModel model(options.config);
  model.reset(steps.front().pc);
  unsigned entries = options.config.ftq_entries;
  size_t next_block = 0;
  unsigned ctis = 0;
  unsigned ftq_idx = 0;
  uint64_t start = 0;
  lanes = 0;

  for (size_t i = 0; i < steps.size(); i++) {
    while (next_block < blocks.size() && blocks[next_block].first_step <= i) {
      if (blocks[next_block].instructions) {
        start = blocks[next_block].start;
        ftq_idx = next_block % entries;
        ctis = 0;
      }
      next_block++;
    }
    const Step &step = steps[i];
    bool has_next = i + 1 < steps.size();

    if (step.trap) {
      if (i == 0 || steps[i - 1].trap || steps[i - 1].pc != step.pc) {
        Lane fault;
        fault.pc = step.pc;
        fault.exc = true;
        fault.ftq_idx = ftq_idx;
        fault.cause = unsigned(step.cause);
        fault.tval = step.tval;
        std::string error = model.deliver(fault);
        if (!error.empty()) return error;
      }
      FetchModel::Redirect redirect;
      redirect.kind = FetchModel::Kind::serialize;
      redirect.ftq_idx = ftq_idx;
      redirect.pc = step.pc;
      redirect.target = has_next ? steps[i + 1].pc : 0;
      std::string error = model.redirect(redirect);
      if (!error.empty()) return error;
      continue;
    }

    Insn insn = decode(step.bits);
    uint64_t next = step.pc + insn.length;
    uint64_t actual = has_next ? steps[i + 1].pc : next;
    if (has_next && steps[i + 1].trap && steps[i + 1].pc == step.pc) actual = next;
    Lane lane;
    lane.pc = step.pc;
    lane.bits = insn.bits;
    lane.rvc = insn.length == 2;
    lane.ftq_idx = ftq_idx;
    lane.offset = unsigned((step.pc + insn.length - 2 - start) / 2);
    lane.pred_target = next;
    if (is_cti(insn.cti)) {
      ctis++;
      lane.slot_valid = true;
      lane.slot = (!options.config.no_bypass && ctis == 1 && insn.cti == Cti::cond) ? 0 : 1;
      lane.pred_taken = actual != next;
      lane.pred_target = actual;
    }
    if (int(next_block) - 1 == corrupt_block && step.pc != blocks[corrupt_block].start) lane.offset++;
    lanes++;
    std::string error = model.deliver(lane);
    if (!error.empty()) return error;

    if (insn.serializing && !(has_next && steps[i + 1].trap)) {
      FetchModel::Redirect redirect;
      redirect.kind = FetchModel::Kind::serialize;
      redirect.ftq_idx = ftq_idx;
      redirect.pc = step.pc;
      redirect.target = actual;
      error = model.redirect(redirect);
      if (!error.empty()) return error;
    }
  }
  return "";
}

// the loop predictor alone on the trace: after the warm-up exits of each backward branch, none
// of its directions may be wrong
static bool loop_run(const Options &options, const std::vector<Step> &steps, std::string &figure) {
  LoopTraceResult loop = run_loop_trace(steps, options.config.no_bypass, options.loop_partition, options.loop_delay,
                                        unsigned(options.loop_warmup));
  if (!loop.error.empty()) return fail(options, loop.error);
  uint64_t wrong = 0;
  uint64_t warm = 0;
  std::string loops;
  for (const auto &exit : loop.exits) {
    auto late = loop.late_wrong.find(exit.first);
    uint64_t count = late == loop.late_wrong.end() ? 0 : late->second;
    wrong += count;
    warm += exit.second > unsigned(options.loop_warmup);
    char text[96];
    std::snprintf(text, sizeof text, "%s%llx: %llu exits, %llu wrong late", loops.empty() ? "" : "; ",
                  (unsigned long long)exit.first, (unsigned long long)exit.second, (unsigned long long)count);
    loops += text;
  }
  char text[300];
  std::snprintf(text, sizeof text,
                "loop model alone: %llu blocks, %llu repairs (%llu leave counts other than the resolved path's), "
                "%llu allocations, %llu failed allocations, %llu records of replaced "
                "entries, %llu overrides, %llu loops past %d exits, %llu wrong directions after warm-up",
                (unsigned long long)loop.blocks, (unsigned long long)loop.repairs,
                (unsigned long long)loop.repair_differences, (unsigned long long)loop.allocations,
                (unsigned long long)loop.aged,
                (unsigned long long)loop.stale, (unsigned long long)loop.overrides, (unsigned long long)warm,
                options.loop_warmup, (unsigned long long)wrong);
  std::fprintf(stderr, "%s: %s (%s)\n", options.name.c_str(), text, loops.c_str());
  if (!warm) return fail(options, std::string(text) + ", so no loop was checked");
  if (!loop.repairs || loop.repair_differences) return fail(options, text);
  // the replacement program changes one trip count on purpose, so its exits are not counted
  if (options.loop_replace && (!loop.stale || !loop.aged)) return fail(options, text);
  if ((wrong && !options.loop_replace) || !loop.overrides) return fail(options, text);
  figure = text;
  return true;
}

static bool run(const Options &options) {
  Image image;
  std::string error;
  if (!image.load_elf(options.elf, error)) return fail(options, error);
  std::vector<Step> steps;
  if (!read_trace(options.trace, steps, error)) return fail(options, error);

  // trace bits against the image
  uint64_t instructions = 0;
  uint64_t modified = 0;
  for (size_t i = 0; i < steps.size(); i++) {
    const Step &step = steps[i];
    if (step.trap) continue;
    instructions++;
    Translation low = translate(image, step.mode, step.pc);
    if (!low.ok) return fail(options, "trace pc " + std::to_string(step.pc) + " does not translate in the image");
    uint32_t bits = image.read16(low.physical);
    if ((bits & 3) == 3) {
      Translation high = translate(image, step.mode, step.pc + 2);
      if (!high.ok) return fail(options, "second half of a traced instruction does not translate");
      bits |= uint32_t(image.read16(high.physical)) << 16;
    }
    if (bits != step.bits) {
      modified++;
      std::fprintf(stderr, "%s: pc %llx traced %x memory %x\n", options.name.c_str(), (unsigned long long)step.pc, step.bits, bits);
    }
    Store store;
    if (store_of(step, store) && !(i + 1 < steps.size() && steps[i + 1].trap && steps[i + 1].pc == step.pc))
      apply_store(image, step, store);
  }
  if (modified) return fail(options, std::to_string(modified) + " traced instructions differ from memory");

  std::vector<ArchBlock> blocks = partition(steps, options.config.no_bypass, error);
  if (!error.empty()) return fail(options, error);
  uint64_t taken = 0;
  uint64_t blocks_with_instructions = 0;
  for (const ArchBlock &block : blocks) {
    taken += block.taken_exit;
    blocks_with_instructions += block.instructions != 0;
  }

  uint64_t lanes = 0;
  error = ideal_run(options, steps, blocks, -1, lanes);
  if (!error.empty()) return fail(options, "ideal delivery rejected: " + error);
  if (lanes != instructions) return fail(options, "ideal delivery lost instructions");

  // the model must reject a corrupted block
  uint64_t ignored;
  int victim = int(blocks.size() / 2);
  while (victim < int(blocks.size()) && blocks[victim].instructions < 2) victim++;
  if (victim < int(blocks.size()) && ideal_run(options, steps, blocks, victim, ignored).empty())
    return fail(options, "a corrupted offset was not detected");

  std::string loop_figure;
  if (options.loop_warmup >= 0 && !loop_run(options, steps, loop_figure)) return false;

  std::printf("PASS %s: %llu instructions, %llu blocks, %.2f instructions per block, %.1f%% taken exits, "
              "memory follows %s\n",
              options.name.c_str(), (unsigned long long)instructions, (unsigned long long)blocks.size(),
              double(instructions) / double(blocks.size()), 100.0 * double(taken) / double(blocks.size()),
              "every traced instruction");
  if (!loop_figure.empty()) std::printf("  %s\n", loop_figure.c_str());
  return true;
}

int main(int argc, char **argv) {
  Options options;
  for (int i = 1; i + 1 < argc; i += 2) {
    std::string key = argv[i];
    std::string value = argv[i + 1];
    if (key == "--name") options.name = value;
    else if (key == "--elf") options.elf = value;
    else if (key == "--trace") options.trace = value;
    else if (key == "--ftq") options.config.ftq_entries = std::stoul(value);
    else if (key == "--ras") options.config.ras_entries = std::stoul(value);
    else if (key == "--policy") options.config.no_bypass = value == "nobypass";
    else if (key == "--loop-exits") options.loop_warmup = std::stoi(value);
    else if (key == "--loop-delay") options.loop_delay = std::stoul(value);
    else if (key == "--loop-partition") options.loop_partition = value == "on";
    else if (key == "--loop-replace") options.loop_replace = value == "on";
    else {
      std::printf("FAIL %s: unknown option %s\n", options.name.c_str(), key.c_str());
      return 1;
    }
  }
  return run(options) ? 0 : 1;
}
