typedef unsigned long word;

#define SYMBOLS 16
#define NODES (2 * SYMBOLS - 1)
#define MESSAGE 2800

static volatile word sink;
static unsigned char message[MESSAGE];
static unsigned char decoded[MESSAGE];
static word bits[MESSAGE / 4];
static word seed = 0x853c49e6748fea9bul;

static word weight[NODES];
static int child[NODES][2];
static int parent_of[NODES];
static word code_of[SYMBOLS];
static int length_of[SYMBOLS];

__attribute__((noinline)) static word next_random(void) {
  seed ^= seed << 13;
  seed ^= seed >> 7;
  seed ^= seed << 17;
  return seed;
}

// geometric symbol frequencies with a few flat ones mixed in
__attribute__((noinline)) static int draw_symbol(void) {
  word random = next_random();
  if ((random & 15) == 0) return (int)((random >> 4) % SYMBOLS);
  int symbol = 0;
  random >>= 8;
  while ((random & 1) && symbol < SYMBOLS - 1) {
    symbol++;
    random >>= 1;
  }
  return symbol;
}

__attribute__((noinline)) static int build_tree(void) {
  for (int node = 0; node < NODES; node++) parent_of[node] = -1;
  for (int symbol = 0; symbol < SYMBOLS; symbol++) weight[symbol] += 1;
  int count = SYMBOLS;
  while (count < NODES) {
    int first = -1;
    int second = -1;
    for (int node = 0; node < count; node++) {
      if (parent_of[node] >= 0) continue;
      if (first < 0 || weight[node] < weight[first]) {
        second = first;
        first = node;
      } else if (second < 0 || weight[node] < weight[second]) {
        second = node;
      }
    }
    weight[count] = weight[first] + weight[second];
    child[count][0] = first;
    child[count][1] = second;
    parent_of[first] = count;
    parent_of[second] = count;
    count++;
  }
  return count - 1;
}

__attribute__((noinline)) static void assign_codes(int node, word code, int length) {
  if (node < SYMBOLS) {
    code_of[node] = code;
    length_of[node] = length;
    return;
  }
  assign_codes(child[node][0], code << 1, length + 1);
  assign_codes(child[node][1], (code << 1) | 1, length + 1);
}

__attribute__((noinline)) static long encode(void) {
  long position = 0;
  for (int i = 0; i < MESSAGE; i++) {
    int symbol = message[i];
    for (int bit = length_of[symbol] - 1; bit >= 0; bit--) {
      if ((code_of[symbol] >> bit) & 1) bits[position >> 6] |= 1ul << (position & 63);
      position++;
    }
  }
  return position;
}

__attribute__((noinline)) static int decode(int root, long length) {
  int count = 0;
  int node = root;
  for (long position = 0; position < length; position++) {
    int bit = (int)((bits[position >> 6] >> (position & 63)) & 1);
    node = child[node][bit];
    if (node < SYMBOLS) {
      decoded[count++] = (unsigned char)node;
      node = root;
    }
  }
  return count;
}

int main(void) {
  for (int i = 0; i < MESSAGE; i++) {
    int symbol = draw_symbol();
    message[i] = (unsigned char)symbol;
    weight[symbol]++;
  }
  int root = build_tree();
  assign_codes(root, 0, 0);
  long length = encode();
  int count = decode(root, length);

  word mismatches = 0;
  for (int i = 0; i < count; i++)
    if (decoded[i] != message[i]) mismatches++;
  sink = mismatches * 100000 + (word)count + (word)length;
  return 0;
}
