typedef unsigned long word;

static volatile word sink;

__attribute__((noinline)) static word mix(word *values, int count) {
  word state = 1;
  for (int i = 0; i < count; i++) {
    word value = values[i];
    state += value;
    state ^= state << 3;
    state += i;
    state ^= state >> 5;
    if (value & 1) state -= 2;
  }
  return state;
}

int main(void) {
  word values[32];
  for (int i = 0; i < 32; i++) values[i] = i * 9 + 1;
  word total = 0;
  for (int pass = 0; pass < 40; pass++) {
    total += mix(values, 32);
    values[pass & 31] ^= total;
  }
  sink = total;
  return 0;
}
