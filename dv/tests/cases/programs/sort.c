/* Sorting kernels: quicksort with an insertion-sort cut-off, merge sort, shell sort */

#include "common.h"

#define COUNT 900
#define ROUNDS 2
#define CUTOFF 12

static int data[COUNT];
static int scratch[COUNT];

static void insertion_sort(int *values, int low, int high)
{
    for (int i = low + 1; i <= high; i++) {
        int key = values[i];
        int j = i - 1;
        while (j >= low && values[j] > key) {
            values[j + 1] = values[j];
            j--;
        }
        values[j + 1] = key;
    }
}

static void quick_sort(int *values, int low, int high)
{
    while (high - low > CUTOFF) {
        int middle = low + (high - low) / 2;
        int pivot = values[middle];
        int i = low;
        int j = high;
        while (i <= j) {
            while (values[i] < pivot)
                i++;
            while (values[j] > pivot)
                j--;
            if (i <= j) {
                int swap = values[i];
                values[i] = values[j];
                values[j] = swap;
                i++;
                j--;
            }
        }
        /* Recurse on the smaller side to bound the depth */
        if (j - low < high - i) {
            quick_sort(values, low, j);
            low = i;
        } else {
            quick_sort(values, i, high);
            high = j;
        }
    }
    insertion_sort(values, low, high);
}

static void merge_sort(int *values, int *buffer, int low, int high)
{
    if (high - low < 1)
        return;
    int middle = (low + high) / 2;
    merge_sort(values, buffer, low, middle);
    merge_sort(values, buffer, middle + 1, high);
    int i = low, j = middle + 1, k = low;
    while (i <= middle && j <= high)
        buffer[k++] = values[i] <= values[j] ? values[i++] : values[j++];
    while (i <= middle)
        buffer[k++] = values[i++];
    while (j <= high)
        buffer[k++] = values[j++];
    for (k = low; k <= high; k++)
        values[k] = buffer[k];
}

static void shell_sort(int *values, int count)
{
    static const int gaps[] = {301, 132, 57, 23, 10, 4, 1};
    for (unsigned g = 0; g < sizeof(gaps) / sizeof(gaps[0]); g++) {
        int gap = gaps[g];
        for (int i = gap; i < count; i++) {
            int key = values[i];
            int j = i;
            while (j >= gap && values[j - gap] > key) {
                values[j] = values[j - gap];
                j -= gap;
            }
            values[j] = key;
        }
    }
}

static void fill(int count, int spread)
{
    for (int i = 0; i < count; i++)
        data[i] = (int)(lcg_next() % (uint32_t)spread);
}

static long sum(const int *values, int count)
{
    long total = 0;
    for (int i = 0; i < count; i++)
        total += values[i];
    return total;
}

static int sorted(const int *values, int count)
{
    for (int i = 1; i < count; i++)
        if (values[i - 1] > values[i])
            return 0;
    return 1;
}

int main(void)
{
    int failures = 0;
    lcg_seed(2024);
    for (int round = 0; round < ROUNDS; round++) {
        /* Wide keys, then many duplicates */
        int spread = round == 1 ? 50 : 1 << 20;

        fill(COUNT, spread);
        long before = sum(data, COUNT);
        quick_sort(data, 0, COUNT - 1);
        failures += !sorted(data, COUNT) || sum(data, COUNT) != before;

        fill(COUNT, spread);
        before = sum(data, COUNT);
        merge_sort(data, scratch, 0, COUNT - 1);
        failures += !sorted(data, COUNT) || sum(data, COUNT) != before;

        fill(COUNT, spread);
        before = sum(data, COUNT);
        shell_sort(data, COUNT);
        failures += !sorted(data, COUNT) || sum(data, COUNT) != before;
    }
    return failures;
}
