#include "rt.h"

enum op {
    OP_PUSH,
    OP_LOAD,
    OP_STORE,
    OP_ADD,
    OP_SUB,
    OP_MUL,
    OP_MOD,
    OP_LT,
    OP_EQ,
    OP_JMP,
    OP_JZ,
    OP_JNZ,
    OP_DUP,
    OP_DROP,
    OP_OUT,
    OP_HALT
};

struct insn {
    uint8_t op;
    int32_t arg;
};

// VARIABLES AND LABELS
enum { N, D, PRIME, COUNT, A, B, K, SUM };
enum { OUTER, INNER, NEXT_D, END_INNER, PRIMES_DONE, GCD_OUTER, GCD_LOOP, GCD_END, GCD_DONE, LABELS };

static struct insn code[128];
static int code_len;
static int label_at[LABELS];

static void emit(int op, int32_t arg)
{
    code[code_len].op = op;
    code[code_len].arg = arg;
    code_len++;
}

static void mark(int label)
{
    label_at[label] = code_len;
}

// count primes below 700 by trial division, then sum gcd(k, 360) for k < 250
static void assemble(void)
{
    emit(OP_PUSH, 2); emit(OP_STORE, N);
    emit(OP_PUSH, 0); emit(OP_STORE, COUNT);
    mark(OUTER);
    emit(OP_LOAD, N); emit(OP_PUSH, 700); emit(OP_LT, 0); emit(OP_JZ, PRIMES_DONE);
    emit(OP_PUSH, 2); emit(OP_STORE, D);
    emit(OP_PUSH, 1); emit(OP_STORE, PRIME);
    mark(INNER);
    emit(OP_LOAD, N); emit(OP_LOAD, D); emit(OP_DUP, 0); emit(OP_MUL, 0); emit(OP_LT, 0);
    emit(OP_JNZ, END_INNER);
    emit(OP_LOAD, N); emit(OP_LOAD, D); emit(OP_MOD, 0); emit(OP_JNZ, NEXT_D);
    emit(OP_PUSH, 0); emit(OP_STORE, PRIME); emit(OP_JMP, END_INNER);
    mark(NEXT_D);
    emit(OP_LOAD, D); emit(OP_PUSH, 1); emit(OP_ADD, 0); emit(OP_STORE, D); emit(OP_JMP, INNER);
    mark(END_INNER);
    emit(OP_LOAD, COUNT); emit(OP_LOAD, PRIME); emit(OP_ADD, 0); emit(OP_STORE, COUNT);
    emit(OP_LOAD, N); emit(OP_PUSH, 1); emit(OP_ADD, 0); emit(OP_STORE, N); emit(OP_JMP, OUTER);
    mark(PRIMES_DONE);
    emit(OP_LOAD, COUNT); emit(OP_OUT, 0);
    emit(OP_PUSH, 1); emit(OP_STORE, K); emit(OP_PUSH, 0); emit(OP_STORE, SUM);
    mark(GCD_OUTER);
    emit(OP_LOAD, K); emit(OP_PUSH, 250); emit(OP_LT, 0); emit(OP_JZ, GCD_DONE);
    emit(OP_LOAD, K); emit(OP_STORE, A); emit(OP_PUSH, 360); emit(OP_STORE, B);
    mark(GCD_LOOP);
    emit(OP_LOAD, B); emit(OP_JZ, GCD_END);
    emit(OP_LOAD, A); emit(OP_LOAD, B); emit(OP_MOD, 0); emit(OP_LOAD, B); emit(OP_STORE, A);
    emit(OP_STORE, B); emit(OP_JMP, GCD_LOOP);
    mark(GCD_END);
    emit(OP_LOAD, SUM); emit(OP_LOAD, A); emit(OP_ADD, 0); emit(OP_STORE, SUM);
    emit(OP_LOAD, K); emit(OP_PUSH, 1); emit(OP_ADD, 0); emit(OP_STORE, K); emit(OP_JMP, GCD_OUTER);
    mark(GCD_DONE);
    emit(OP_LOAD, SUM); emit(OP_OUT, 0); emit(OP_HALT, 0);

    // RESOLVE JUMPS
    for (int i = 0; i < code_len; i++)
        if (code[i].op == OP_JMP || code[i].op == OP_JZ || code[i].op == OP_JNZ)
            code[i].arg = label_at[code[i].arg];
}

static int64_t run(const struct insn *code, int length, uint64_t *out, int *outs)
{
    int64_t stack[64];
    int64_t vars[16] = {0};
    int sp = 0, pc = 0;
    int64_t steps = 0;

    while (pc >= 0 && pc < length) {
        const struct insn *in = &code[pc++];
        int64_t a, b;
        steps++;
        switch (in->op) {
        case OP_PUSH: stack[sp++] = in->arg; break;
        case OP_LOAD: stack[sp++] = vars[in->arg]; break;
        case OP_STORE: vars[in->arg] = stack[--sp]; break;
        case OP_ADD: b = stack[--sp]; a = stack[--sp]; stack[sp++] = a + b; break;
        case OP_SUB: b = stack[--sp]; a = stack[--sp]; stack[sp++] = a - b; break;
        case OP_MUL: b = stack[--sp]; a = stack[--sp]; stack[sp++] = a * b; break;
        case OP_MOD: b = stack[--sp]; a = stack[--sp]; stack[sp++] = b ? a % b : 0; break;
        case OP_LT: b = stack[--sp]; a = stack[--sp]; stack[sp++] = a < b; break;
        case OP_EQ: b = stack[--sp]; a = stack[--sp]; stack[sp++] = a == b; break;
        case OP_JMP: pc = in->arg; break;
        case OP_JZ: if (stack[--sp] == 0) pc = in->arg; break;
        case OP_JNZ: if (stack[--sp] != 0) pc = in->arg; break;
        case OP_DUP: stack[sp] = stack[sp - 1]; sp++; break;
        case OP_DROP: sp--; break;
        case OP_OUT: out[(*outs)++] = stack[--sp]; break;
        default: return steps;
        }
        if (sp < 0 || sp >= 64)
            return -1;
    }
    return steps;
}

int main(void)
{
    uint64_t out[4];
    int outs = 0;
    int64_t steps;

    assemble();
    steps = run(code, code_len, out, &outs);

    if (steps < 0 || outs != 2)
        return 1;
    put_num("interp steps", steps);
    put_num("interp primes", out[0]);
    put_num("interp gcd sum", out[1]);
    return 0;
}
