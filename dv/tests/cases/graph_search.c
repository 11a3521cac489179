typedef unsigned long word;

#define NODES 700
#define MAX_EDGES (NODES * 6)
#define SEARCHES 3

static volatile word sink;
static int first_edge[NODES + 1];
static int edge_target[MAX_EDGES];
static int distance[NODES];
static unsigned seen_in[NODES];
static int queue[NODES];
static int stack[MAX_EDGES];
static word seed = 0xda942042e4dd58b5ul;

__attribute__((noinline)) static word next_random(void) {
  seed ^= seed << 13;
  seed ^= seed >> 7;
  seed ^= seed << 17;
  return seed;
}

// a ring keeps every node reachable, and each other edge goes to a near node or to any node
__attribute__((noinline)) static int generate(void) {
  int edges = 0;
  for (int node = 0; node < NODES; node++) {
    first_edge[node] = edges;
    edge_target[edges++] = (node + 1) % NODES;
    word random = next_random();
    int extra = (int)(random % 5);
    random >>= 8;
    for (int i = 0; i < extra; i++) {
      int target;
      if (random & 1) target = (int)((node + 2 + (random >> 1) % 16) % NODES);
      else target = (int)((random >> 1) % NODES);
      edge_target[edges++] = target;
      random >>= 11;
    }
  }
  first_edge[NODES] = edges;
  return edges;
}

__attribute__((noinline)) static word breadth_first(int source, unsigned stamp) {
  int head = 0;
  int tail = 0;
  word sum = 0;
  queue[tail++] = source;
  seen_in[source] = stamp;
  distance[source] = 0;
  while (head < tail) {
    int node = queue[head++];
    sum += (word)distance[node];
    for (int edge = first_edge[node]; edge < first_edge[node + 1]; edge++) {
      int target = edge_target[edge];
      if (seen_in[target] == stamp) continue;
      seen_in[target] = stamp;
      distance[target] = distance[node] + 1;
      queue[tail++] = target;
    }
  }
  return sum;
}

__attribute__((noinline)) static word depth_first(int source, unsigned stamp) {
  int top = 0;
  word order = 0;
  word sum = 0;
  stack[top++] = source;
  while (top > 0) {
    int node = stack[--top];
    if (seen_in[node] == stamp) continue;
    seen_in[node] = stamp;
    sum += (word)node * ++order;
    for (int edge = first_edge[node + 1] - 1; edge >= first_edge[node]; edge--) {
      int target = edge_target[edge];
      if (seen_in[target] != stamp) stack[top++] = target;
    }
  }
  return sum;
}

int main(void) {
  word total = (word)generate();
  unsigned stamp = 1;
  for (int search = 0; search < SEARCHES; search++) {
    int source = (int)(next_random() % NODES);
    total += breadth_first(source, stamp++);
    total += depth_first(source, stamp++) >> 4;
  }
  sink = total;
  return 0;
}
