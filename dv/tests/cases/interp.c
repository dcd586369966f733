#include <stdint.h>

enum opcode {
  OP_HALT,
  OP_PUSH,
  OP_LOAD,
  OP_STORE,
  OP_ADD,
  OP_SUB,
  OP_MUL,
  OP_XOR,
  OP_SHR,
  OP_LT,
  OP_DUP,
  OP_DROP,
  OP_JMP,
  OP_JZ,
  OP_CALL,
  OP_RET,
  OP_COUNT
};

#define STACK_DEPTH 32
#define FRAME_DEPTH 16
#define VARIABLES 8

/* BYTECODE PROGRAMS */

/* sum of (i * i) ^ (i >> 1) for i below 48 */
static const int32_t squares[] = {
  OP_PUSH, 0, OP_STORE, 0,
  OP_PUSH, 0, OP_STORE, 1,
  /* loop at 8 */
  OP_LOAD, 0, OP_PUSH, 48, OP_LT, OP_JZ, 39,
  OP_LOAD, 0, OP_DUP, OP_MUL,
  OP_LOAD, 0, OP_PUSH, 1, OP_SHR, OP_XOR,
  OP_LOAD, 1, OP_ADD, OP_STORE, 1,
  OP_LOAD, 0, OP_PUSH, 1, OP_ADD, OP_STORE, 0,
  OP_JMP, 8,
  /* done at 39 */
  OP_LOAD, 1, OP_HALT,
};

/* greatest common divisor by subtraction, called for several pairs */
static const int32_t gcd[] = {
  OP_PUSH, 0, OP_STORE, 4,
  OP_PUSH, 1071, OP_PUSH, 462, OP_CALL, 40,
  OP_PUSH, 1989, OP_PUSH, 867, OP_CALL, 40,
  OP_PUSH, 4096, OP_PUSH, 1536, OP_CALL, 40,
  OP_PUSH, 377, OP_PUSH, 233, OP_CALL, 40,
  OP_LOAD, 4, OP_HALT,
  OP_HALT, OP_HALT, OP_HALT, OP_HALT, OP_HALT, OP_HALT, OP_HALT, OP_HALT, OP_HALT,
  /* subroutine at 40 */
  OP_STORE, 3, OP_STORE, 2,
  /* loop at 44 */
  OP_LOAD, 2, OP_LOAD, 3, OP_SUB, OP_JZ, 77,
  OP_LOAD, 2, OP_LOAD, 3, OP_LT, OP_JZ, 67,
  OP_LOAD, 3, OP_LOAD, 2, OP_SUB, OP_STORE, 3, OP_JMP, 44,
  /* a larger at 67 */
  OP_LOAD, 2, OP_LOAD, 3, OP_SUB, OP_STORE, 2, OP_JMP, 44,
  OP_HALT,
  /* equal at 77 */
  OP_LOAD, 2, OP_LOAD, 4, OP_ADD, OP_STORE, 4, OP_RET,
};

/* iterative Fibonacci numbers, summed */
static const int32_t fibonacci[] = {
  OP_PUSH, 0, OP_STORE, 0,
  OP_PUSH, 1, OP_STORE, 1,
  OP_PUSH, 0, OP_STORE, 2,
  OP_PUSH, 0, OP_STORE, 5,
  /* loop at 16 */
  OP_LOAD, 2, OP_PUSH, 32, OP_LT, OP_JZ, 50,
  OP_LOAD, 0, OP_LOAD, 1, OP_ADD,
  OP_LOAD, 1, OP_STORE, 0, OP_STORE, 1,
  OP_LOAD, 5, OP_LOAD, 0, OP_XOR, OP_STORE, 5,
  OP_LOAD, 2, OP_PUSH, 1, OP_ADD, OP_STORE, 2,
  OP_JMP, 16,
  /* done at 50 */
  OP_LOAD, 5, OP_DROP, OP_LOAD, 5, OP_HALT,
};

/* THREADED INTERPRETER */

__attribute__((noinline)) static int64_t run_threaded(const int32_t *code) {
  static const void *const dispatch[OP_COUNT] = {
    &&op_halt, &&op_push, &&op_load, &&op_store, &&op_add, &&op_sub, &&op_mul, &&op_xor,
    &&op_shr, &&op_lt, &&op_dup, &&op_drop, &&op_jmp, &&op_jz, &&op_call, &&op_ret,
  };
  int64_t stack[STACK_DEPTH];
  int64_t variables[VARIABLES] = {0};
  const int32_t *frames[FRAME_DEPTH];
  int top = 0;
  int depth = 0;
  const int32_t *pc = code;

#define NEXT goto *dispatch[*pc++]
  NEXT;

op_push:
  stack[top++] = *pc++;
  NEXT;
op_load:
  stack[top++] = variables[*pc++];
  NEXT;
op_store:
  variables[*pc++] = stack[--top];
  NEXT;
op_add:
  top--;
  stack[top - 1] += stack[top];
  NEXT;
op_sub:
  top--;
  stack[top - 1] -= stack[top];
  NEXT;
op_mul:
  top--;
  stack[top - 1] *= stack[top];
  NEXT;
op_xor:
  top--;
  stack[top - 1] ^= stack[top];
  NEXT;
op_shr:
  top--;
  stack[top - 1] >>= stack[top];
  NEXT;
op_lt:
  top--;
  stack[top - 1] = stack[top - 1] < stack[top];
  NEXT;
op_dup:
  stack[top] = stack[top - 1];
  top++;
  NEXT;
op_drop:
  top--;
  NEXT;
op_jmp:
  pc = code + *pc;
  NEXT;
op_jz:
  if (stack[--top] == 0) {
    pc = code + *pc;
  } else {
    pc++;
  }
  NEXT;
op_call:
  frames[depth++] = pc + 1;
  pc = code + *pc;
  NEXT;
op_ret:
  pc = frames[--depth];
  NEXT;
op_halt:
  return stack[top - 1];
#undef NEXT
}

/* SWITCH INTERPRETER */

__attribute__((noinline)) static int64_t run_switch(const int32_t *code) {
  int64_t stack[STACK_DEPTH];
  int64_t variables[VARIABLES] = {0};
  const int32_t *frames[FRAME_DEPTH];
  int top = 0;
  int depth = 0;
  const int32_t *pc = code;

  for (;;) {
    switch (*pc++) {
      case OP_PUSH: stack[top++] = *pc++; break;
      case OP_LOAD: stack[top++] = variables[*pc++]; break;
      case OP_STORE: variables[*pc++] = stack[--top]; break;
      case OP_ADD: top--; stack[top - 1] += stack[top]; break;
      case OP_SUB: top--; stack[top - 1] -= stack[top]; break;
      case OP_MUL: top--; stack[top - 1] *= stack[top]; break;
      case OP_XOR: top--; stack[top - 1] ^= stack[top]; break;
      case OP_SHR: top--; stack[top - 1] >>= stack[top]; break;
      case OP_LT: top--; stack[top - 1] = stack[top - 1] < stack[top]; break;
      case OP_DUP: stack[top] = stack[top - 1]; top++; break;
      case OP_DROP: top--; break;
      case OP_JMP: pc = code + *pc; break;
      case OP_JZ: pc = stack[--top] == 0 ? code + *pc : pc + 1; break;
      case OP_CALL: frames[depth++] = pc + 1; pc = code + *pc; break;
      case OP_RET: pc = frames[--depth]; break;
      default: return stack[top - 1];
    }
  }
}

/* REFERENCE RESULTS */

static int64_t expect_squares(void) {
  int64_t sum = 0;
  for (int64_t i = 0; i < 48; i++) {
    sum += (i * i) ^ (i >> 1);
  }
  return sum;
}

static int64_t divisor(int64_t a, int64_t b) {
  while (a != b) {
    if (a < b) {
      b -= a;
    } else {
      a -= b;
    }
  }
  return a;
}

static int64_t expect_gcd(void) {
  return divisor(1071, 462) + divisor(1989, 867) + divisor(4096, 1536) + divisor(377, 233);
}

static int64_t expect_fibonacci(void) {
  int64_t a = 0;
  int64_t b = 1;
  int64_t mix = 0;
  for (int i = 0; i < 32; i++) {
    int64_t next = a + b;
    a = b;
    b = next;
    mix ^= a;
  }
  return mix;
}

int main(void) {
  int errors = 0;
  errors += run_threaded(squares) != expect_squares();
  errors += run_threaded(gcd) != expect_gcd();
  errors += run_threaded(fibonacci) != expect_fibonacci();
  errors += run_switch(squares) != expect_squares();
  errors += run_switch(gcd) != expect_gcd();
  errors += run_switch(fibonacci) != expect_fibonacci();
  return errors;
}
