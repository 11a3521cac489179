typedef unsigned long word;

#define ROUNDS 220

static volatile word sink;
static volatile int far;
static volatile int near;
static word seed = 0xbb67ae8584caa73bul;

__attribute__((noinline)) static word next_random(void) {
  seed ^= seed << 13;
  seed ^= seed >> 7;
  seed ^= seed << 17;
  return seed;
}

__attribute__((noinline)) static word step_up(word value) { return value * 3 + 1; }
__attribute__((noinline)) static word step_down(word value) { return value ^ (value >> 3); }

// one conditional branch per iteration and the same trip count on every call
__attribute__((noinline)) static word spin(word value, int count) {
  for (int i = 0; i < count; i++) value += value >> 3;
  return value;
}

// the second test of each bit repeats the first about 70 and 310 conditional outcomes later, so
// only the histories of 128 and 512 outcomes can see the first. The bits are read back from
// memory, so the compiler cannot merge the two tests.
int main(void) {
  word value = 1;
  word agree = 0;
  for (int round = 0; round < ROUNDS; round++) {
    word random = next_random();
    far = (int)(random >> 20) & 1;
    near = (int)(random >> 40) & 1;
    if (far) value = step_up(value);
    else value = step_down(value);
    value = spin(value, 180);
    if (near) value = step_up(value);
    else value = step_down(value);
    value = spin(value, 68);
    if (near) agree += step_up(value) & 1;
    else agree += step_down(value) & 3;
    value = spin(value, 58);
    if (far) agree += step_up(agree) & 1;
    else agree += step_down(agree) & 3;
  }
  sink = value + agree;
  return 0;
}
