#include <cstdio>
#include <string>
#include <vector>

#include "cbp/gm_cbp_replay.h"
#include "gm_tb.h"

namespace gm {

namespace {

constexpr unsigned kLongestSpan = 4096;

struct SpanPhase {
  unsigned span = 0;
  uint64_t start = 0;
  uint64_t round = 0;
  uint64_t end = 0;
  unsigned rounds = 0;
  uint64_t design = 0;
  uint64_t ahead = 0;
  uint64_t plain = 0;
};

}  // namespace

// Each phase of the program is a copy of the kernel at label span_<N>, whose rounds start at
// span_<N>_round; the copies follow one another and the last ends at span_end.
std::string Testbench::span_report(bool &target_met) {
  std::vector<SpanPhase> phases;
  for (unsigned span = 1; span <= kLongestSpan; span++) {
    std::string label = "span_" + std::to_string(span);
    SpanPhase phase;
    phase.span = span;
    phase.start = image_.symbol(label);
    phase.round = image_.symbol(label + "_round");
    if (phase.start && phase.round) phases.push_back(phase);
  }
  uint64_t last = image_.symbol("span_end");
  target_met = false;
  if (phases.empty() || !last) return "the program has no span_<N>, span_<N>_round and span_end labels";
  for (size_t p = 0; p < phases.size(); p++) phases[p].end = p + 1 < phases.size() ? phases[p + 1].start : last;

  std::string error;
  std::vector<ArchBlock> blocks = partition(steps_, false, error);
  if (!error.empty()) return "the trace does not partition into blocks: " + error;
  std::vector<uint8_t> ahead = cbp_replay(steps_, blocks, true);
  std::vector<uint8_t> plain = cbp_replay(steps_, blocks, false);

  // rounds after the warm-up rounds of each phase
  for (size_t i = 0; i < steps_.size(); i++) {
    uint64_t pc = steps_[i].pc;
    size_t phase = 0;
    while (phase < phases.size() && !(pc >= phases[phase].start && pc < phases[phase].end)) phase++;
    if (phase == phases.size()) continue;
    SpanPhase &current = phases[phase];
    if (pc == current.round) current.rounds++;
    if (current.rounds <= options_.warm_rounds || decode(steps_[i].bits).cti != Cti::cond) continue;
    current.design += mispredicted_steps_.count(i);
    current.ahead += ahead[i];
    current.plain += plain[i];
  }

  target_met = true;
  char head[120];
  std::snprintf(head, sizeof head,
                "conditional mispredicts per round (design/ahead model/model without ahead indexing, bound %.2f):",
                options_.target);
  std::string text = head;
  std::string missed;
  for (const SpanPhase &current : phases) {
    if (current.rounds <= options_.warm_rounds) {
      target_met = false;
      missed += " " + std::to_string(current.span) + " ran no round after warm-up;";
      continue;
    }
    double rounds = double(current.rounds - options_.warm_rounds);
    double design = double(current.design) / rounds;
    double model_ahead = double(current.ahead) / rounds;
    double model_plain = double(current.plain) / rounds;
    char line[96];
    std::snprintf(line, sizeof line, " %u %.2f/%.2f/%.2f", current.span, design, model_ahead, model_plain);
    text += line;
    std::printf("span %u: %.0f rounds measured, %.3f %.3f %.3f conditional mispredicts per round (design, ahead "
                "model, model without ahead indexing)\n",
                current.span, rounds, design, model_ahead, model_plain);
    if (model_plain <= options_.target && design > options_.target) {
      target_met = false;
      missed += " " + std::to_string(current.span);
    }
  }
  if (!missed.empty()) text += "; over the bound where the model without ahead indexing is within it:" + missed;

  // a run that stopped early leaves the design's figures short
  if (!(trace_done_ && blocks_.empty())) {
    target_met = false;
    text += "; the design did not commit the whole trace";
  }
  return text;
}

}  // namespace gm
