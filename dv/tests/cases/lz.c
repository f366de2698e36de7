#include "rt.h"

#define TEXT_LEN 2400
#define WINDOW   127
#define MIN_RUN  3
#define MAX_RUN  18

static uint8_t text[TEXT_LEN];
static uint8_t packed[2 * TEXT_LEN];
static uint8_t unpacked[TEXT_LEN];

static const char *const words[] = {
    "the", "branch", "predictor", "fetch", "block", "weight", "row", "bank",
    "history", "sum", "commit", "ring", "tag", "queue", "lane", "of", "a",
    "taken", "not", "and",
};

static int make_text(void)
{
    int n = 0;
    while (n < TEXT_LEN - 16) {
        const char *w = words[rand_next() % (sizeof words / sizeof words[0])];
        while (*w)
            text[n++] = *w++;
        text[n++] = (rand_next() & 7) ? ' ' : '\n';
    }
    return n;
}

// A token is 0 and a literal, or a length and a distance.
static int compress(const uint8_t *in, int n, uint8_t *out)
{
    int pos = 0, len = 0;
    while (pos < n) {
        int best_len = 0, best_dist = 0;
        int start = pos > WINDOW ? pos - WINDOW : 0;
        for (int cand = start; cand < pos; cand++) {
            if (in[cand] != in[pos])
                continue;
            int run = 1;
            while (run < MAX_RUN && pos + run < n && in[cand + run] == in[pos + run])
                run++;
            if (run > best_len) {
                best_len = run;
                best_dist = pos - cand;
            }
        }
        if (best_len >= MIN_RUN) {
            out[len++] = best_len;
            out[len++] = best_dist;
            pos += best_len;
        } else {
            out[len++] = 0;
            out[len++] = in[pos++];
        }
    }
    return len;
}

static int expand(const uint8_t *in, int n, uint8_t *out)
{
    int len = 0;
    for (int i = 0; i < n; i += 2) {
        if (in[i] == 0) {
            out[len++] = in[i + 1];
        } else {
            for (int k = 0; k < in[i]; k++, len++)
                out[len] = out[len - in[i + 1]];
        }
    }
    return len;
}

int main(void)
{
    rand_seed(99);
    int n = make_text();
    int packed_len = compress(text, n, packed);
    int unpacked_len = expand(packed, packed_len, unpacked);

    if (unpacked_len != n || memcmp(text, unpacked, n) != 0)
        return 1;
    put_num("lz input", n);
    put_num("lz packed", packed_len);
    return 0;
}
