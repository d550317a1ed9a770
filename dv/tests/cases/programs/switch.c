/* Tokenizer: a switch over each character of generated assignments */

#include "common.h"

#define STATEMENTS 500

struct counts {
    int names;
    int numbers;
    long number_sum;
    int operators;
    int assignments;
    int statements;
    int depth;
    int deepest;
    int spaces;
    int others;
};

static char text[256];
static int length;
static int numbers_written;
static long numbers_written_sum;

static void emit(const char *word)
{
    while (*word)
        text[length++] = *word++;
}

static void emit_number(uint32_t value)
{
    char digits[12];
    int count = 0;
    numbers_written++;
    numbers_written_sum += value;
    do {
        digits[count++] = (char)('0' + value % 10);
        value /= 10;
    } while (value);
    while (count)
        text[length++] = digits[--count];
}

/* Operand: a name, a number or a bracketed sum */
static void emit_operand(int nesting)
{
    uint32_t choice = lcg_next() % 8;
    if (choice < 3) {
        text[length++] = (char)('a' + lcg_next() % 26);
        if (choice == 2)
            text[length++] = (char)('0' + lcg_next() % 10);
    } else if (choice < 6 || nesting > 2) {
        emit_number(lcg_next() % 1000);
    } else {
        text[length++] = '(';
        emit_operand(nesting + 1);
        emit(" + ");
        emit_operand(nesting + 1);
        text[length++] = ')';
    }
}

/* One statement of the form: name = operand op operand ; */
static void write_statement(void)
{
    static const char *const operators[] = {" + ", " - ", " * ", " / ", " < ", " > ", " & ", " | "};
    length = 0;
    text[length++] = (char)('a' + lcg_next() % 26);
    emit(" = ");
    emit_operand(0);
    emit(operators[lcg_next() % 8]);
    emit_operand(0);
    emit(lcg_next() % 4 ? ";\n" : "; ");
    text[length] = 0;
}

static void tokenize(const char *input, struct counts *counts)
{
    for (const char *at = input; *at;) {
        char c = *at++;
        switch (c) {
        case ' ':
        case '\n':
            counts->spaces++;
            break;
        case '0' ... '9': {
            long value = c - '0';
            while (*at >= '0' && *at <= '9')
                value = 10 * value + (*at++ - '0');
            counts->numbers++;
            counts->number_sum += value;
            break;
        }
        case 'a' ... 'z':
            while ((*at >= 'a' && *at <= 'z') || (*at >= '0' && *at <= '9'))
                at++;
            counts->names++;
            break;
        case '(':
            if (++counts->depth > counts->deepest)
                counts->deepest = counts->depth;
            break;
        case ')':
            counts->depth--;
            break;
        case '+':
        case '-':
        case '*':
        case '/':
        case '<':
        case '>':
        case '&':
        case '|':
            counts->operators++;
            break;
        case '=':
            counts->assignments++;
            break;
        case ';':
            counts->statements++;
            break;
        default:
            counts->others++;
            break;
        }
    }
}

int main(void)
{
    int failures = 0;
    struct counts counts = {0};
    int statements = 0, spaces = 0, opens = 0;
    lcg_seed(4242);
    for (int statement = 0; statement < STATEMENTS; statement++) {
        write_statement();
        tokenize(text, &counts);

        /* Count the same characters with a plain loop */
        for (int i = 0; i < length; i++) {
            statements += text[i] == ';';
            spaces += text[i] == ' ' || text[i] == '\n';
            opens += text[i] == '(';
        }
    }
    failures += counts.statements != STATEMENTS || statements != STATEMENTS;
    failures += counts.assignments != STATEMENTS || counts.spaces != spaces;
    failures += counts.depth != 0 || counts.others != 0;
    failures += counts.numbers != numbers_written || counts.number_sum != numbers_written_sum;

    /* Each bracket adds one operator and one operand */
    failures += counts.operators != STATEMENTS + opens;
    failures += counts.names + counts.numbers != 2 * STATEMENTS + counts.operators;
    failures += counts.deepest < 1 || counts.deepest > 3;
    return failures;
}
