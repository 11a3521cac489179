typedef unsigned long word;

static volatile word sink;

__attribute__((noinline)) static word depth(word level) {
  if (level == 0) return 1;
  return depth(level - 1) + (level & 3);
}

__attribute__((noinline)) static word leaf_a(word value) { return value * 3 + 1; }
__attribute__((noinline)) static word leaf_b(word value) { return value ^ 0x5a; }
__attribute__((noinline)) static word leaf_c(word value) { return value >> 1; }
__attribute__((noinline)) static word middle(word value) { return leaf_a(value) + leaf_b(value); }
__attribute__((noinline)) static word upper(word value) { return middle(value) + leaf_c(middle(value)); }

static word (*const table[])(word) = {leaf_a, leaf_b, leaf_c, middle};

__attribute__((noinline)) static word dispatch(word selector, word value) {
  switch (selector) {
    case 0: return value + 11;
    case 1: return value * 5;
    case 2: return value - 7;
    case 3: return value ^ 0x33;
    case 4: return value << 2;
    case 5: return value >> 3;
    case 6: return value | 0x100;
    case 7: return value & 0xff;
    case 8: return value + selector;
    case 9: return ~value;
    default: return value;
  }
}

__attribute__((noinline)) static word fib(word n) { return n < 2 ? n : fib(n - 1) + fib(n - 2); }

int main(void) {
  word total = 0;
  for (word i = 0; i < 3; i++) total += depth(100);
  for (word i = 0; i < 60; i++) total += upper(i);
  for (word i = 0; i < 200; i++) total += table[(i * 7) & 3](i);
  for (word i = 0; i < 200; i++) total += dispatch((i * 13) % 11, total);
  total += fib(12);
  sink = total;
  return 0;
}
