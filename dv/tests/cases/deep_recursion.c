typedef unsigned long word;

// every descent fills the stack, so only its return to main and main's own return at the end can
// miss their predictions, which gives at most DESCENTS + 1 mispredicted returns
#define DEPTH 300
#define DESCENTS 6

static volatile word sink;

__attribute__((noinline)) static word descend(word level) {
  if (level == 0) return 1;
  word below = descend(level - 1);
  return below ^ (below >> 3) ^ level;
}

int main(void) {
  word total = 0;
  for (int descent = 0; descent < DESCENTS; descent++) total += descend(DEPTH + (word)descent);
  sink = total;
  return 0;
}
