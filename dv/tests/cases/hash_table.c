typedef unsigned long word;

#define SLOTS 1024
#define OPERATIONS 3500
#define EMPTY 0x8000000000000000ul
#define DELETED 0x8000000000000001ul

static volatile word sink;
static word slot_keys[SLOTS];
static word slot_values[SLOTS];
static word seed = 0x9e3779b97f4a7c15ul;

__attribute__((noinline)) static word next_random(void) {
  seed ^= seed << 13;
  seed ^= seed >> 7;
  seed ^= seed << 17;
  return seed;
}

static unsigned long slot_of(word key) { return ((key * 0x9e3779b97f4a7c15ul) >> 40) & (SLOTS - 1); }

__attribute__((noinline)) static long find(word key) {
  unsigned long slot = slot_of(key);
  for (int probe = 0; probe < SLOTS; probe++) {
    word seen = slot_keys[slot];
    if (seen == key) return (long)slot;
    if (seen == EMPTY) return -1;
    slot = (slot + 1) & (SLOTS - 1);
  }
  return -1;
}

__attribute__((noinline)) static int insert(word key, word value) {
  unsigned long slot = slot_of(key);
  long reuse = -1;
  for (int probe = 0; probe < SLOTS; probe++) {
    word seen = slot_keys[slot];
    if (seen == key) {
      slot_values[slot] += value;
      return 0;
    }
    if (seen == DELETED && reuse < 0) reuse = (long)slot;
    if (seen == EMPTY) {
      if (reuse >= 0) slot = (unsigned long)reuse;
      slot_keys[slot] = key;
      slot_values[slot] = value;
      return 1;
    }
    slot = (slot + 1) & (SLOTS - 1);
  }
  if (reuse < 0) return -1;
  slot_keys[reuse] = key;
  slot_values[reuse] = value;
  return 1;
}

__attribute__((noinline)) static int erase(word key) {
  long slot = find(key);
  if (slot < 0) return 0;
  slot_keys[slot] = DELETED;
  return 1;
}

int main(void) {
  for (int i = 0; i < SLOTS; i++) {
    slot_keys[i] = EMPTY;
    slot_values[i] = (word)i;
  }

  // the key range is a little above the slot count, so lookups both hit and miss
  word total = 0;
  word live = 0;
  for (int operation = 0; operation < OPERATIONS; operation++) {
    word random = next_random();
    word key = (random >> 8) % 1200 + 1;
    switch (random & 7) {
      case 0:
      case 1:
      case 2:
        if (live < SLOTS * 3 / 4) live += insert(key, random >> 32);
        break;
      case 3:
        live -= erase(key);
        break;
      default: {
        long slot = find(key);
        total += slot < 0 ? 1 : slot_values[slot];
        break;
      }
    }
  }
  sink = total + live;
  return 0;
}
