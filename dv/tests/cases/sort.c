#include "rt.h"

#define COUNT 1600

static int32_t keys[COUNT];
static int32_t work[COUNT];
static int32_t scratch[COUNT];

static void insertion_sort(int32_t *a, int n)
{
    for (int i = 1; i < n; i++) {
        int32_t v = a[i];
        int j = i - 1;
        while (j >= 0 && a[j] > v) {
            a[j + 1] = a[j];
            j--;
        }
        a[j + 1] = v;
    }
}

static void quick_sort(int32_t *a, int n)
{
    while (n > 12) {
        int32_t pivot = a[n / 2];
        int i = 0, j = n - 1;
        for (;;) {
            while (a[i] < pivot)
                i++;
            while (a[j] > pivot)
                j--;
            if (i >= j)
                break;
            int32_t t = a[i];
            a[i++] = a[j];
            a[j--] = t;
        }
        if (j + 1 < n - j - 1) {
            quick_sort(a, j + 1);
            a += j + 1;
            n -= j + 1;
        } else {
            quick_sort(a + j + 1, n - j - 1);
            n = j + 1;
        }
    }
    insertion_sort(a, n);
}

static void merge_sort(int32_t *a, int32_t *tmp, int n)
{
    if (n < 2)
        return;
    int half = n / 2;
    merge_sort(a, tmp, half);
    merge_sort(a + half, tmp, n - half);
    int i = 0, j = half, k = 0;
    while (i < half && j < n)
        tmp[k++] = a[i] <= a[j] ? a[i++] : a[j++];
    while (i < half)
        tmp[k++] = a[i++];
    while (j < n)
        tmp[k++] = a[j++];
    memcpy(a, tmp, n * sizeof *a);
}

static int sorted(const int32_t *a, int n)
{
    for (int i = 1; i < n; i++)
        if (a[i - 1] > a[i])
            return 0;
    return 1;
}

int main(void)
{
    uint64_t sum = 0;

    rand_seed(12345);
    for (int i = 0; i < COUNT; i++)
        keys[i] = (int32_t)(rand_next() % 100000) - 50000;

    memcpy(work, keys, sizeof keys);
    quick_sort(work, COUNT);
    if (!sorted(work, COUNT))
        return 1;

    memcpy(scratch, keys, sizeof keys);
    merge_sort(scratch, work, COUNT);
    if (!sorted(scratch, COUNT))
        return 2;

    for (int i = 0; i < COUNT; i++)
        sum = sum * 31 + (uint32_t)scratch[i];
    put_num("sort checksum", sum);
    return 0;
}
