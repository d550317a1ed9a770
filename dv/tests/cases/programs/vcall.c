/* Virtual calls: shapes calling their methods through a table of function pointers */

#include "common.h"

#define SHAPES 48
#define ROUNDS 120

enum kind { SQUARE, RECTANGLE, TRIANGLE, HEXAGON };

struct shape;

struct methods {
    long (*area)(const struct shape *shape);
    long (*perimeter)(const struct shape *shape);
    void (*grow)(struct shape *shape, int step);
};

struct shape {
    const struct methods *methods;
    enum kind kind;
    int width;
    int height;
};

/* Twice the area, so that every shape has an integer one */
static long square_area(const struct shape *shape)
{
    return 2L * shape->width * shape->width;
}

static long square_perimeter(const struct shape *shape)
{
    return 4L * shape->width;
}

static void square_grow(struct shape *shape, int step)
{
    shape->width = (shape->width + step) & 63;
}

static long rectangle_area(const struct shape *shape)
{
    return 2L * shape->width * shape->height;
}

static long rectangle_perimeter(const struct shape *shape)
{
    return 2L * (shape->width + shape->height);
}

static void rectangle_grow(struct shape *shape, int step)
{
    shape->width = (shape->width + step) & 63;
    shape->height = (shape->height + 2 * step) & 63;
}

static long triangle_area(const struct shape *shape)
{
    return (long)shape->width * shape->height;
}

static long triangle_perimeter(const struct shape *shape)
{
    return 3L * shape->width;
}

static void triangle_grow(struct shape *shape, int step)
{
    shape->height = (shape->height + 3 * step) & 63;
}

static long hexagon_area(const struct shape *shape)
{
    return 5L * shape->width * shape->width + shape->height;
}

static long hexagon_perimeter(const struct shape *shape)
{
    return 6L * shape->width;
}

static void hexagon_grow(struct shape *shape, int step)
{
    shape->width = (shape->width ^ step) & 63;
}

static const struct methods square_methods = {square_area, square_perimeter, square_grow};
static const struct methods rectangle_methods = {rectangle_area, rectangle_perimeter, rectangle_grow};
static const struct methods triangle_methods = {triangle_area, triangle_perimeter, triangle_grow};
static const struct methods hexagon_methods = {hexagon_area, hexagon_perimeter, hexagon_grow};

static const struct methods *const methods_of[] = {
    [SQUARE] = &square_methods,
    [RECTANGLE] = &rectangle_methods,
    [TRIANGLE] = &triangle_methods,
    [HEXAGON] = &hexagon_methods,
};

/* Repeating order of the kinds along the array */
static const enum kind pattern[] = {
    SQUARE, RECTANGLE, TRIANGLE, SQUARE, HEXAGON, RECTANGLE, SQUARE, TRIANGLE, TRIANGLE, HEXAGON, RECTANGLE, SQUARE,
};

static struct shape shapes[SHAPES];
static struct shape mirror[SHAPES];

/* Same sums and growth without the tables, from the kind field */
static long direct_sum(const struct shape *shape)
{
    long w = shape->width, h = shape->height;
    if (shape->kind == SQUARE)
        return 2 * w * w + 4 * w;
    if (shape->kind == RECTANGLE)
        return 2 * w * h + 2 * (w + h);
    if (shape->kind == TRIANGLE)
        return w * h + 3 * w;
    return 5 * w * w + h + 6 * w;
}

static void direct_grow(struct shape *shape, int step)
{
    if (shape->kind == SQUARE || shape->kind == RECTANGLE)
        shape->width = (shape->width + step) & 63;
    if (shape->kind == RECTANGLE)
        shape->height = (shape->height + 2 * step) & 63;
    if (shape->kind == TRIANGLE)
        shape->height = (shape->height + 3 * step) & 63;
    if (shape->kind == HEXAGON)
        shape->width = (shape->width ^ step) & 63;
}

int main(void)
{
    int failures = 0;

    /* Build the shapes in the fixed pattern */
    lcg_seed(777);
    for (int i = 0; i < SHAPES; i++) {
        enum kind kind = pattern[i % (sizeof pattern / sizeof pattern[0])];
        shapes[i].methods = methods_of[kind];
        shapes[i].kind = kind;
        shapes[i].width = 1 + lcg_next() % 40;
        shapes[i].height = 1 + lcg_next() % 40;
        mirror[i] = shapes[i];
    }

    for (int round = 0; round < ROUNDS; round++) {
        int step = round & 7;

        /* Sum and grow the mirror directly */
        long expected = 0;
        for (int i = 0; i < SHAPES; i++) {
            expected += direct_sum(&mirror[i]);
            direct_grow(&mirror[i], step);
        }

        /* Call every method of every shape */
        long total = 0;
        for (int i = 0; i < SHAPES; i++) {
            struct shape *shape = &shapes[i];
            total += shape->methods->area(shape);
            total += shape->methods->perimeter(shape);
            shape->methods->grow(shape, step);
        }
        failures += total != expected;
    }

    /* Compare the final sizes */
    for (int i = 0; i < SHAPES; i++)
        failures += shapes[i].width != mirror[i].width || shapes[i].height != mirror[i].height;
    return failures;
}
