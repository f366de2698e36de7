#include "rt.h"

#define SIEVE_N   3000
#define KEYS      160
#define KEY_BASE  3200
#define MEM_WORDS 3400
#define CALLS_N   600

enum op {
    OP_LI,
    OP_MOV,
    OP_ADD,
    OP_SUB,
    OP_MUL,
    OP_AND,
    OP_XOR,
    OP_SHR,
    OP_ADDI,
    OP_LD,
    OP_ST,
    OP_BLT,
    OP_BGE,
    OP_BEQ,
    OP_BNE,
    OP_JMP,
    OP_CALL,
    OP_OUT,
    OP_HALT,
    OPS
};

// r[a] = r[b] op r[c], or with imm as constant, address offset, target or helper
struct insn {
    uint8_t op, a, b, c;
    int32_t imm;
};

// NATIVE HELPERS
typedef int64_t (*helper_fn)(int64_t, int64_t);

static int64_t helper_mix(int64_t x, int64_t y)
{
    uint64_t h = (uint64_t)x ^ ((uint64_t)y * 0x9e3779b97f4a7c15ull);
    h ^= h >> 29;
    h *= 0xbf58476d1ce4e5b9ull;
    h ^= h >> 32;
    return (int64_t)h;
}

static int64_t helper_gcd(int64_t x, int64_t y)
{
    while (y) {
        int64_t t = x % y;
        x = y;
        y = t;
    }
    return x;
}

static int64_t helper_isqrt(int64_t x, int64_t y)
{
    uint64_t v = (uint64_t)x, root = 0, bit = 1ull << 62;
    (void)y;
    while (bit > v)
        bit >>= 2;
    for (; bit; bit >>= 2) {
        if (v >= root + bit) {
            v -= root + bit;
            root = (root >> 1) + bit;
        } else {
            root >>= 1;
        }
    }
    return (int64_t)root;
}

static int64_t helper_popcount(int64_t x, int64_t y)
{
    uint64_t v = (uint64_t)x;
    int64_t n = 0;
    (void)y;
    for (; v; v &= v - 1)
        n++;
    return n;
}

enum { H_MIX, H_GCD, H_ISQRT, H_POPCOUNT, HELPERS };

static helper_fn helpers[HELPERS] = {helper_mix, helper_gcd, helper_isqrt, helper_popcount};

// ASSEMBLER
static struct insn code[160];
static int code_len;

static int emit(int op, int a, int b, int c, int32_t imm)
{
    code[code_len].op = op;
    code[code_len].a = a;
    code[code_len].b = b;
    code[code_len].c = c;
    code[code_len].imm = imm;
    return code_len++;
}

static void patch(int at)
{
    code[at].imm = code_len;
}

// Register 0 holds zero by convention.
static void assemble(void)
{
    int outer, inner, next, count, skip, loop, done, fill, place, sum;

    // SIEVE OF ERATOSTHENES
    emit(OP_LI, 0, 0, 0, 0);
    emit(OP_LI, 1, 0, 0, 2);
    emit(OP_LI, 2, 0, 0, SIEVE_N);
    emit(OP_LI, 9, 0, 0, 1);
    outer = emit(OP_MUL, 3, 1, 1, 0);
    count = emit(OP_BGE, 3, 2, 0, 0);
    emit(OP_LD, 4, 1, 0, 0);
    next = emit(OP_BNE, 4, 0, 0, 0);
    inner = emit(OP_ST, 9, 3, 0, 0);
    emit(OP_ADD, 3, 3, 1, 0);
    emit(OP_BLT, 3, 2, 0, inner);
    patch(next);
    emit(OP_ADDI, 1, 1, 0, 1);
    emit(OP_JMP, 0, 0, 0, outer);
    patch(count);
    emit(OP_LI, 1, 0, 0, 2);
    emit(OP_LI, 5, 0, 0, 0);
    loop = emit(OP_LD, 4, 1, 0, 0);
    skip = emit(OP_BNE, 4, 0, 0, 0);
    emit(OP_ADDI, 5, 5, 0, 1);
    patch(skip);
    emit(OP_ADDI, 1, 1, 0, 1);
    emit(OP_BLT, 1, 2, 0, loop);
    emit(OP_OUT, 5, 0, 0, 0);

    // KEYS FROM THE MIX HELPER
    emit(OP_LI, 1, 0, 0, 0);
    emit(OP_LI, 2, 0, 0, KEYS);
    emit(OP_LI, 6, 0, 0, 12345);
    emit(OP_LI, 7, 0, 0, 0xffff);
    fill = emit(OP_CALL, 6, 6, 1, H_MIX);
    emit(OP_AND, 4, 6, 7, 0);
    emit(OP_ST, 4, 1, 0, KEY_BASE);
    emit(OP_ADDI, 1, 1, 0, 1);
    emit(OP_BLT, 1, 2, 0, fill);

    // INSERTION SORT
    emit(OP_LI, 1, 0, 0, 1);
    outer = emit(OP_BGE, 1, 2, 0, 0);
    emit(OP_LD, 4, 1, 0, KEY_BASE);
    emit(OP_ADDI, 3, 1, 0, -1);
    inner = emit(OP_BLT, 3, 0, 0, 0);
    emit(OP_LD, 5, 3, 0, KEY_BASE);
    place = emit(OP_BGE, 4, 5, 0, 0);
    emit(OP_ST, 5, 3, 0, KEY_BASE + 1);
    emit(OP_ADDI, 3, 3, 0, -1);
    emit(OP_JMP, 0, 0, 0, inner);
    patch(inner);
    patch(place);
    emit(OP_ST, 4, 3, 0, KEY_BASE + 1);
    emit(OP_ADDI, 1, 1, 0, 1);
    emit(OP_JMP, 0, 0, 0, outer);
    patch(outer);

    // CHECKSUM OF THE SORTED KEYS
    emit(OP_LI, 1, 0, 0, 0);
    emit(OP_LI, 6, 0, 0, 0);
    sum = emit(OP_LD, 4, 1, 0, KEY_BASE);
    emit(OP_CALL, 6, 6, 4, H_MIX);
    emit(OP_ADDI, 1, 1, 0, 1);
    emit(OP_BLT, 1, 2, 0, sum);
    emit(OP_OUT, 6, 0, 0, 0);

    // GCD, SQUARE ROOT AND POPULATION COUNT
    emit(OP_LI, 1, 0, 0, 1);
    emit(OP_LI, 2, 0, 0, CALLS_N);
    emit(OP_LI, 8, 0, 0, 360);
    emit(OP_LI, 5, 0, 0, 0);
    loop = emit(OP_CALL, 4, 1, 8, H_GCD);
    emit(OP_ADD, 5, 5, 4, 0);
    emit(OP_MUL, 6, 1, 1, 0);
    emit(OP_ADD, 6, 6, 1, 0);
    emit(OP_CALL, 4, 6, 0, H_ISQRT);
    emit(OP_ADD, 5, 5, 4, 0);
    emit(OP_XOR, 6, 6, 8, 0);
    emit(OP_CALL, 4, 6, 0, H_POPCOUNT);
    emit(OP_SUB, 5, 5, 4, 0);
    emit(OP_SHR, 6, 6, 0, 3);
    emit(OP_ADD, 5, 5, 6, 0);
    emit(OP_ADDI, 1, 1, 0, 1);
    done = emit(OP_BGE, 1, 2, 0, 0);
    emit(OP_JMP, 0, 0, 0, loop);
    patch(done);
    emit(OP_MOV, 7, 5, 0, 0);
    emit(OP_OUT, 7, 0, 0, 0);
    emit(OP_HALT, 0, 0, 0, 0);
}

// THREADED INTERPRETER
// Every handler ends in its own computed goto, so each has its own dispatch jump.
static int64_t run(const struct insn *program, int64_t *mem, int64_t *out, int *outs)
{
    static void *const handler[OPS] = {
        &&op_li, &&op_mov, &&op_add, &&op_sub, &&op_mul, &&op_and, &&op_xor,
        &&op_shr, &&op_addi, &&op_ld, &&op_st, &&op_blt, &&op_bge, &&op_beq,
        &&op_bne, &&op_jmp, &&op_call, &&op_out, &&op_halt,
    };
    int64_t r[16] = {0};
    const struct insn *ip = program;
    const struct insn *in;
    int64_t steps = 0;

#define DISPATCH()                      \
    do {                                \
        steps++;                        \
        in = ip++;                      \
        goto *handler[in->op];          \
    } while (0)

    DISPATCH();
op_li:   r[in->a] = in->imm; DISPATCH();
op_mov:  r[in->a] = r[in->b]; DISPATCH();
op_add:  r[in->a] = r[in->b] + r[in->c]; DISPATCH();
op_sub:  r[in->a] = r[in->b] - r[in->c]; DISPATCH();
op_mul:  r[in->a] = r[in->b] * r[in->c]; DISPATCH();
op_and:  r[in->a] = r[in->b] & r[in->c]; DISPATCH();
op_xor:  r[in->a] = r[in->b] ^ r[in->c]; DISPATCH();
op_shr:  r[in->a] = (int64_t)((uint64_t)r[in->b] >> in->imm); DISPATCH();
op_addi: r[in->a] = r[in->b] + in->imm; DISPATCH();
op_ld:   r[in->a] = mem[r[in->b] + in->imm]; DISPATCH();
op_st:   mem[r[in->b] + in->imm] = r[in->a]; DISPATCH();
op_blt:  if (r[in->a] < r[in->b]) ip = program + in->imm; DISPATCH();
op_bge:  if (r[in->a] >= r[in->b]) ip = program + in->imm; DISPATCH();
op_beq:  if (r[in->a] == r[in->b]) ip = program + in->imm; DISPATCH();
op_bne:  if (r[in->a] != r[in->b]) ip = program + in->imm; DISPATCH();
op_jmp:  ip = program + in->imm; DISPATCH();
op_call: r[in->a] = helpers[in->imm](r[in->b], r[in->c]); DISPATCH();
op_out:  out[(*outs)++] = r[in->a]; DISPATCH();
op_halt: return steps;
#undef DISPATCH
}

// REFERENCE RESULTS IN PLAIN C
static int64_t keys[KEYS];

static void reference(int64_t *expect)
{
    int64_t primes = 0, h = 12345, acc = 0;
    static uint8_t composite[SIEVE_N];

    for (int i = 2; i < SIEVE_N; i++) {
        if (composite[i])
            continue;
        primes++;
        for (int j = 2 * i; j < SIEVE_N; j += i)
            composite[j] = 1;
    }
    expect[0] = primes;

    for (int k = 0; k < KEYS; k++) {
        h = helper_mix(h, k);
        keys[k] = h & 0xffff;
    }
    for (int i = 1; i < KEYS; i++)
        for (int j = i; j > 0 && keys[j - 1] > keys[j]; j--) {
            int64_t t = keys[j];
            keys[j] = keys[j - 1];
            keys[j - 1] = t;
        }
    h = 0;
    for (int k = 0; k < KEYS; k++)
        h = helper_mix(h, keys[k]);
    expect[1] = h;

    for (int64_t k = 1; k < CALLS_N; k++) {
        int64_t v = k * k + k;
        acc += helper_gcd(k, 360) + helper_isqrt(v, 0);
        v ^= 360;
        acc += (v >> 3) - helper_popcount(v, 0);
    }
    expect[2] = acc;
}

static int64_t mem[MEM_WORDS];

int main(void)
{
    int64_t out[4], expect[3];
    int outs = 0;
    int64_t steps;

    assemble();
    steps = run(code, mem, out, &outs);
    reference(expect);

    if (outs != 3)
        return 1;
    for (int k = 0; k < 3; k++)
        if (out[k] != expect[k])
            return 2 + k;
    for (int k = 1; k < KEYS; k++)
        if (mem[KEY_BASE + k - 1] > mem[KEY_BASE + k])
            return 5;
    put_num("vm steps", steps);
    put_num("vm primes", out[0]);
    put_num("vm key checksum", (uint64_t)out[1]);
    put_num("vm helper sum", (uint64_t)out[2]);
    return 0;
}
