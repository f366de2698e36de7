#include "rt.h"

#define DIM 28

static int32_t a[DIM][DIM];
static int32_t b[DIM][DIM];
static int32_t bt[DIM][DIM];
static int32_t c[DIM][DIM];

static void multiply(void)
{
    for (int i = 0; i < DIM; i++)
        for (int j = 0; j < DIM; j++) {
            int32_t acc = 0;
            for (int k = 0; k < DIM; k++)
                acc += a[i][k] * bt[j][k];
            c[i][j] = acc;
        }
}

static void transpose(int32_t dst[DIM][DIM], int32_t src[DIM][DIM])
{
    for (int i = 0; i < DIM; i += 4)
        for (int j = 0; j < DIM; j += 4)
            for (int ii = i; ii < i + 4 && ii < DIM; ii++)
                for (int jj = j; jj < j + 4 && jj < DIM; jj++)
                    dst[jj][ii] = src[ii][jj];
}

// clamp, so the next pass stays in range
static void relu_scale(void)
{
    for (int i = 0; i < DIM; i++)
        for (int j = 0; j < DIM; j++) {
            int32_t v = c[i][j] >> 8;
            if (v < 0)
                v = 0;
            else if (v > 255)
                v = 255 - (v & 63);
            a[i][j] = v - 96;
        }
}

int main(void)
{
    uint64_t sum = 0;

    rand_seed(4242);
    for (int i = 0; i < DIM; i++)
        for (int j = 0; j < DIM; j++) {
            a[i][j] = (int32_t)(rand_next() % 201) - 100;
            b[i][j] = (int32_t)(rand_next() % 201) - 100;
        }

    transpose(bt, b);
    for (int pass = 0; pass < 4; pass++) {
        multiply();
        relu_scale();
        transpose(bt, a);
        transpose(b, bt);
    }

    for (int i = 0; i < DIM; i++)
        for (int j = 0; j < DIM; j++)
            sum = sum * 7 + (uint32_t)c[i][j];
    put_num("matrix checksum", sum);
    return 0;
}
