typedef unsigned long word;

enum {
  OP_HALT,
  OP_PUSH,
  OP_LOAD,
  OP_STORE,
  OP_ADD,
  OP_SUB,
  OP_MUL,
  OP_MOD,
  OP_LESS,
  OP_EQUAL,
  OP_JUMP_ZERO,
  OP_JUMP,
  OP_DUP,
  OP_DROP,
  OP_INC,
  OP_HALVE,
};

#define CODE_SIZE 256
#define LABELS 16

static volatile word sink;
static long code[CODE_SIZE];
static long label_at[LABELS];
static int code_length;

static void emit(long value) { code[code_length++] = value; }
static void emit_op(long op, long argument) {
  emit(op);
  emit(argument);
}
static void place(int label) { label_at[label] = code_length; }

// jump arguments are label numbers until the program is finished
__attribute__((noinline)) static void link_labels(void) {
  for (int pc = 0; pc < code_length;) {
    long op = code[pc];
    if (op == OP_JUMP || op == OP_JUMP_ZERO) code[pc + 1] = label_at[code[pc + 1]];
    pc += (op == OP_PUSH || op == OP_LOAD || op == OP_STORE || op == OP_INC || op == OP_JUMP ||
           op == OP_JUMP_ZERO) ? 2 : 1;
  }
}

// primes below the limit by trial division, then Collatz steps of the numbers below an eighth of it
__attribute__((noinline)) static void assemble(long limit) {
  enum { outer, inner, composite, next, done, collatz, chain, step, even, chain_end, all_done };
  code_length = 0;
  emit_op(OP_PUSH, 2);
  emit_op(OP_STORE, 0);
  emit_op(OP_PUSH, 0);
  emit_op(OP_STORE, 1);
  place(outer);
  emit_op(OP_LOAD, 0);
  emit_op(OP_PUSH, limit);
  emit(OP_LESS);
  emit_op(OP_JUMP_ZERO, done);
  emit_op(OP_PUSH, 2);
  emit_op(OP_STORE, 2);
  place(inner);
  emit_op(OP_LOAD, 2);
  emit(OP_DUP);
  emit(OP_MUL);
  emit_op(OP_LOAD, 0);
  emit(OP_LESS);
  emit_op(OP_LOAD, 2);
  emit(OP_DUP);
  emit(OP_MUL);
  emit_op(OP_LOAD, 0);
  emit(OP_EQUAL);
  emit(OP_ADD);
  emit_op(OP_JUMP_ZERO, next);
  emit_op(OP_LOAD, 0);
  emit_op(OP_LOAD, 2);
  emit(OP_MOD);
  emit_op(OP_JUMP_ZERO, composite);
  emit_op(OP_INC, 2);
  emit_op(OP_JUMP, inner);
  place(next);
  emit_op(OP_INC, 1);
  place(composite);
  emit_op(OP_INC, 0);
  emit_op(OP_JUMP, outer);

  place(done);
  emit_op(OP_PUSH, 1);
  emit_op(OP_STORE, 0);
  emit_op(OP_PUSH, 0);
  emit_op(OP_STORE, 3);
  place(collatz);
  emit_op(OP_LOAD, 0);
  emit_op(OP_PUSH, limit / 8);
  emit(OP_LESS);
  emit_op(OP_JUMP_ZERO, all_done);
  emit_op(OP_LOAD, 0);
  emit_op(OP_STORE, 4);
  place(chain);
  emit_op(OP_LOAD, 4);
  emit_op(OP_PUSH, 1);
  emit(OP_EQUAL);
  emit_op(OP_JUMP_ZERO, step);
  emit_op(OP_JUMP, chain_end);
  place(step);
  emit_op(OP_INC, 3);
  emit_op(OP_LOAD, 4);
  emit_op(OP_PUSH, 2);
  emit(OP_MOD);
  emit(OP_DUP);
  emit_op(OP_JUMP_ZERO, even);
  emit(OP_DROP);
  emit_op(OP_LOAD, 4);
  emit_op(OP_PUSH, 3);
  emit(OP_MUL);
  emit_op(OP_PUSH, 1);
  emit(OP_ADD);
  emit_op(OP_STORE, 4);
  emit_op(OP_JUMP, chain);
  place(even);
  emit(OP_DROP);
  emit_op(OP_LOAD, 4);
  emit(OP_HALVE);
  emit_op(OP_STORE, 4);
  emit_op(OP_JUMP, chain);
  place(chain_end);
  emit_op(OP_INC, 0);
  emit_op(OP_JUMP, collatz);
  place(all_done);
  emit(OP_HALT);
  link_labels();
}

__attribute__((noinline)) static word run(word *variables) {
  long stack[32];
  int top = 0;
  int pc = 0;
  word executed = 0;
  for (;;) {
    long op = code[pc++];
    executed++;
    switch (op) {
      case OP_HALT:
        return executed;
      case OP_PUSH:
        stack[top++] = code[pc++];
        break;
      case OP_LOAD:
        stack[top++] = (long)variables[code[pc++]];
        break;
      case OP_STORE:
        variables[code[pc++]] = (word)stack[--top];
        break;
      case OP_ADD:
        top--;
        stack[top - 1] += stack[top];
        break;
      case OP_SUB:
        top--;
        stack[top - 1] -= stack[top];
        break;
      case OP_MUL:
        top--;
        stack[top - 1] *= stack[top];
        break;
      case OP_MOD:
        top--;
        stack[top - 1] %= stack[top];
        break;
      case OP_LESS:
        top--;
        stack[top - 1] = stack[top - 1] < stack[top];
        break;
      case OP_EQUAL:
        top--;
        stack[top - 1] = stack[top - 1] == stack[top];
        break;
      case OP_JUMP_ZERO:
        if (stack[--top] == 0) pc = (int)code[pc];
        else pc++;
        break;
      case OP_JUMP:
        pc = (int)code[pc];
        break;
      case OP_DUP:
        stack[top] = stack[top - 1];
        top++;
        break;
      case OP_DROP:
        top--;
        break;
      case OP_INC:
        variables[code[pc++]]++;
        break;
      case OP_HALVE:
        stack[top - 1] >>= 1;
        break;
      default:
        return ~0ul;
    }
  }
}

int main(void) {
  word variables[8];
  word total = 0;
  for (long limit = 100; limit <= 140; limit += 40) {
    for (int i = 0; i < 8; i++) variables[i] = (word)i + 1;
    assemble(limit);
    total += run(variables);
    total += variables[1] * 1000 + variables[3];
  }
  sink = total;
  return 0;
}
