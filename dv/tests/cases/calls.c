#include "rt.h"

#define SAMPLES  3000
#define RECORDS  300
#define TEXT_LEN 4000

// FILTER STAGES
struct stage;

struct stage_ops {
    int32_t (*step)(struct stage *st, int32_t x);
};

struct stage {
    const struct stage_ops *ops;
    int kind;
    int32_t param;
    int32_t state[3];
};

enum { GAIN, OFFSET, DELAY, CLIP, FIR, KINDS };

static int32_t gain_step(struct stage *st, int32_t x)
{
    return (x * st->param) >> 4;
}

static int32_t offset_step(struct stage *st, int32_t x)
{
    return x + st->param;
}

static int32_t delay_step(struct stage *st, int32_t x)
{
    int32_t y = st->state[0];
    st->state[0] = x;
    return (x + y) >> 1;
}

static int32_t clip_step(struct stage *st, int32_t x)
{
    if (x > st->param)
        return st->param;
    if (x < -st->param)
        return -st->param;
    return x;
}

static int32_t fir_step(struct stage *st, int32_t x)
{
    int32_t y = (x + 3 * st->state[0] + 3 * st->state[1] + st->state[2]) >> 3;
    st->state[2] = st->state[1];
    st->state[1] = st->state[0];
    st->state[0] = x;
    return y;
}

static const struct stage_ops ops_of[KINDS] = {
    {gain_step}, {offset_step}, {delay_step}, {clip_step}, {fir_step},
};

static const int chain_kind[] = {GAIN, DELAY, FIR, OFFSET, CLIP, FIR, GAIN};
static const int32_t chain_param[] = {24, 0, 0, -40, 900, 0, 11};
#define STAGES ((int)(sizeof chain_kind / sizeof chain_kind[0]))

static struct stage chain[STAGES];

static void chain_reset(void)
{
    for (int k = 0; k < STAGES; k++) {
        memset(&chain[k], 0, sizeof chain[k]);
        chain[k].ops = &ops_of[chain_kind[k]];
        chain[k].kind = chain_kind[k];
        chain[k].param = chain_param[k];
    }
}

static int32_t chain_run(int32_t x)
{
    for (int k = 0; k < STAGES; k++)
        x = chain[k].ops->step(&chain[k], x);
    return x;
}

// Same arithmetic written out per kind, with no call through a pointer.
static int32_t chain_direct(int32_t x)
{
    for (int k = 0; k < STAGES; k++) {
        struct stage *st = &chain[k];
        int32_t y;
        switch (st->kind) {
        case GAIN:
            x = (x * st->param) >> 4;
            break;
        case OFFSET:
            x += st->param;
            break;
        case DELAY:
            y = st->state[0];
            st->state[0] = x;
            x = (x + y) >> 1;
            break;
        case CLIP:
            x = x > st->param ? st->param : x < -st->param ? -st->param : x;
            break;
        default:
            y = (x + 3 * st->state[0] + 3 * st->state[1] + st->state[2]) >> 3;
            st->state[2] = st->state[1];
            st->state[1] = st->state[0];
            st->state[0] = x;
            x = y;
            break;
        }
    }
    return x;
}

// RECORDS SORTED THROUGH A COMPARATOR
struct record {
    int32_t key;
    char name[8];
};

typedef int (*compare_fn)(const struct record *, const struct record *);

static struct record records[RECORDS];

static int by_key(const struct record *a, const struct record *b)
{
    return (a->key > b->key) - (a->key < b->key);
}

static int by_name(const struct record *a, const struct record *b)
{
    return strcmp(a->name, b->name);
}

static int by_key_down(const struct record *a, const struct record *b)
{
    return (a->key < b->key) - (a->key > b->key);
}

static void shell_sort(struct record *a, int n, compare_fn cmp)
{
    static const int gaps[] = {109, 41, 19, 5, 1};
    for (int g = 0; g < 5; g++) {
        int gap = gaps[g];
        for (int i = gap; i < n; i++) {
            struct record r = a[i];
            int j = i;
            for (; j >= gap && cmp(&a[j - gap], &r) > 0; j -= gap)
                a[j] = a[j - gap];
            a[j] = r;
        }
    }
}

static int in_order(const struct record *a, int n, int field, int down)
{
    for (int i = 1; i < n; i++) {
        int order = field ? strcmp(a[i - 1].name, a[i].name)
                          : (a[i - 1].key > a[i].key) - (a[i - 1].key < a[i].key);
        if (down ? order < 0 : order > 0)
            return 0;
    }
    return 1;
}

// TOKENIZER WITH A HANDLER PER CHARACTER CLASS
enum { C_SPACE, C_ALPHA, C_DIGIT, C_PUNCT, CLASSES };
enum { IN_NONE, IN_WORD, IN_NUMBER };

struct counts {
    int state;
    int words, numbers, puncts;
};

static void on_space(struct counts *c)
{
    c->state = IN_NONE;
}

static void on_alpha(struct counts *c)
{
    if (c->state != IN_WORD)
        c->words++;
    c->state = IN_WORD;
}

static void on_digit(struct counts *c)
{
    if (c->state == IN_NONE || c->state == IN_NUMBER) {
        if (c->state == IN_NONE)
            c->numbers++;
        c->state = IN_NUMBER;
    }
}

static void on_punct(struct counts *c)
{
    c->puncts++;
    c->state = IN_NONE;
}

static void (*const on_class[CLASSES])(struct counts *) = {on_space, on_alpha, on_digit, on_punct};

static char text[TEXT_LEN + 1];
static uint8_t class_of[128];

static void make_text(void)
{
    static const char punct[] = ".,;:!?()";
    int n = 0;
    while (n < TEXT_LEN - 12) {
        uint64_t r = rand_next();
        int len = 1 + (int)(r % 7);
        if ((r >> 8) % 4 == 0) {
            for (int k = 0; k < len; k++)
                text[n++] = '0' + (rand_next() % 10);
        } else {
            for (int k = 0; k < len; k++)
                text[n++] = 'a' + (rand_next() % 26);
        }
        if ((r >> 16) % 3 == 0)
            text[n++] = punct[(r >> 20) % 8];
        text[n++] = ' ';
    }
    text[n] = 0;
}

static void count_direct(const char *s, struct counts *c)
{
    int state = IN_NONE;
    for (; *s; s++) {
        char ch = *s;
        if (ch >= 'a' && ch <= 'z') {
            if (state != IN_WORD)
                c->words++;
            state = IN_WORD;
        } else if (ch >= '0' && ch <= '9') {
            if (state == IN_NONE)
                c->numbers++;
            if (state != IN_WORD)
                state = IN_NUMBER;
        } else if (ch == ' ') {
            state = IN_NONE;
        } else {
            c->puncts++;
            state = IN_NONE;
        }
    }
}

int main(void)
{
    uint64_t sum = 0, expect = 0;
    struct counts got = {0}, want = {0};

    // PIPELINE
    rand_seed(4242);
    chain_reset();
    for (int i = 0; i < SAMPLES; i++)
        sum = sum * 33 + (uint32_t)chain_run((int32_t)(rand_next() % 2001) - 1000);
    rand_seed(4242);
    chain_reset();
    for (int i = 0; i < SAMPLES; i++)
        expect = expect * 33 + (uint32_t)chain_direct((int32_t)(rand_next() % 2001) - 1000);
    if (sum != expect)
        return 1;

    // SORTS
    for (int i = 0; i < RECORDS; i++) {
        uint64_t r = rand_next();
        records[i].key = (int32_t)(r % 5000);
        for (int k = 0; k < 7; k++)
            records[i].name[k] = 'a' + (r >> (8 + 5 * k)) % 26;
        records[i].name[7] = 0;
    }
    shell_sort(records, RECORDS, by_key);
    if (!in_order(records, RECORDS, 0, 0))
        return 2;
    shell_sort(records, RECORDS, by_name);
    if (!in_order(records, RECORDS, 1, 0))
        return 3;
    shell_sort(records, RECORDS, by_key_down);
    if (!in_order(records, RECORDS, 0, 1))
        return 4;

    // TOKENS
    make_text();
    for (int ch = 0; ch < 128; ch++)
        class_of[ch] = C_PUNCT;
    class_of[' '] = C_SPACE;
    for (int ch = 'a'; ch <= 'z'; ch++)
        class_of[ch] = C_ALPHA;
    for (int ch = '0'; ch <= '9'; ch++)
        class_of[ch] = C_DIGIT;
    for (const char *s = text; *s; s++)
        on_class[class_of[(uint8_t)*s]](&got);
    count_direct(text, &want);
    if (got.words != want.words || got.numbers != want.numbers || got.puncts != want.puncts)
        return 5;

    put_num("calls pipeline checksum", sum);
    put_num("calls words", got.words);
    put_num("calls numbers", got.numbers);
    put_num("calls punctuation", got.puncts);
    return 0;
}
