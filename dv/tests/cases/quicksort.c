typedef unsigned long word;

#define KEY_COUNT 600
#define ROUNDS 4

static volatile word sink;
static word keys[KEY_COUNT];
static word seed = 0x2545f4914f6cdd1dul;

__attribute__((noinline)) static word next_random(void) {
  seed ^= seed << 13;
  seed ^= seed >> 7;
  seed ^= seed << 17;
  return seed;
}

__attribute__((noinline)) static void insertion_sort(word *items, long low, long high) {
  for (long i = low + 1; i <= high; i++) {
    word value = items[i];
    long j = i - 1;
    while (j >= low && items[j] > value) {
      items[j + 1] = items[j];
      j--;
    }
    items[j + 1] = value;
  }
}

__attribute__((noinline)) static void quicksort(word *items, long low, long high) {
  while (high - low > 8) {
    word pivot = items[low + (high - low) / 2];
    long i = low;
    long j = high;
    while (i <= j) {
      while (items[i] < pivot) i++;
      while (items[j] > pivot) j--;
      if (i <= j) {
        word swap = items[i];
        items[i] = items[j];
        items[j] = swap;
        i++;
        j--;
      }
    }

    // recurse into the smaller part to bound the stack
    if (j - low < high - i) {
      quicksort(items, low, j);
      low = i;
    } else {
      quicksort(items, i, high);
      high = j;
    }
  }
  insertion_sort(items, low, high);
}

__attribute__((noinline)) static word out_of_order(const word *items, long count) {
  word faults = 0;
  for (long i = 1; i < count; i++)
    if (items[i - 1] > items[i]) faults++;
  return faults;
}

int main(void) {
  word total = 0;
  for (int round = 0; round < ROUNDS; round++) {
    // narrow keys in odd rounds, so equal keys meet the pivot
    word mask = (round & 1) ? 0xff : 0xffffff;
    for (long i = 0; i < KEY_COUNT; i++) keys[i] = next_random() & mask;
    quicksort(keys, 0, KEY_COUNT - 1);
    total += out_of_order(keys, KEY_COUNT) * 1000 + keys[KEY_COUNT / 2];
  }
  sink = total;
  return 0;
}
