/* ==========================================================================
 * header_check.c : records built and read through thm_regs.h
 * ========================================================================== */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "thm_regs.h"

#define LINE_CHARS  32768
#define MAX_VALUES  1024
#define CHAN_BYTES  1152

static char line[LINE_CHARS];
static unsigned long long values[MAX_VALUES];

/* --------------------------------------------------------------------------
 * Registers
 * -------------------------------------------------------------------------- */
struct reg_row {
    const char *name;
    uint32_t    offset;
    uint32_t    mask;       /* 0 where the header gives no mask */
};

static const struct reg_row reg_rows[] = {
    {"ID",          THM_ID,             THM_ID_CODE_MASK | THM_ID_MAJOR_MASK | THM_ID_MINOR_MASK},
    {"CTRL",        THM_CTRL,           THM_CTRL_ENABLE | THM_CTRL_PERF_EN | THM_CTRL_PERF_CLEAR},
    {"STATUS",      THM_STATUS,         THM_STATUS_BUSY | THM_STATUS_RING0_ACTIVE |
                                        THM_STATUS_RING1_ACTIVE | THM_STATUS_CPL_HOLD},
    {"ERR",         THM_ERR,            THM_ERR_CPL_WRITE | THM_ERR_DOORBELL | THM_ERR_CONFIG},
    {"IRQ_STATUS",  THM_IRQ_STATUS,     THM_IRQ_CPL | THM_IRQ_ERR},
    {"IRQ_ENABLE",  THM_IRQ_ENABLE,     THM_IRQ_CPL | THM_IRQ_ERR},
    {"IRQ_COUNT",   THM_IRQ_COUNT,      THM_IRQ_COUNT_MASK},
    {"IRQ_TIMER",   THM_IRQ_TIMER,      THM_IRQ_TIMER_MASK},
    {"R0_BASE_LO",  THM_R_BASE_LO(0),   THM_R_BASE_LO_MASK},
    {"R0_BASE_HI",  THM_R_BASE_HI(0),   THM_R_BASE_HI_MASK},
    {"R0_SIZE",     THM_R_SIZE(0),      THM_R_INDEX_MASK},
    {"R0_HEAD",     THM_R_HEAD(0),      THM_R_INDEX_MASK},
    {"R0_TAIL",     THM_R_TAIL(0),      THM_R_INDEX_MASK},
    {"R0_ABORT",    THM_R_ABORT(0),     THM_R_ABORT_ABORT},
    {"R1_BASE_LO",  THM_R_BASE_LO(1),   THM_R_BASE_LO_MASK},
    {"R1_BASE_HI",  THM_R_BASE_HI(1),   THM_R_BASE_HI_MASK},
    {"R1_SIZE",     THM_R_SIZE(1),      THM_R_INDEX_MASK},
    {"R1_HEAD",     THM_R_HEAD(1),      THM_R_INDEX_MASK},
    {"R1_TAIL",     THM_R_TAIL(1),      THM_R_INDEX_MASK},
    {"R1_ABORT",    THM_R_ABORT(1),     THM_R_ABORT_ABORT},
    {"C_BASE_LO",   THM_C_BASE_LO,      THM_C_BASE_LO_MASK},
    {"C_BASE_HI",   THM_C_BASE_HI,      THM_C_BASE_HI_MASK},
    {"C_SIZE",      THM_C_SIZE,         THM_C_INDEX_MASK},
    {"C_TAIL",      THM_C_TAIL,         THM_C_INDEX_MASK},
    {"C_HEAD",      THM_C_HEAD,         THM_C_INDEX_MASK},
    {"CYCLES_LO",   THM_CYCLES_LO,      0},
    {"CYCLES_HI",   THM_CYCLES_HI,      0},
    {"ABUSY_LO",    THM_ABUSY_LO,       0},
    {"ABUSY_HI",    THM_ABUSY_HI,       0},
    {"BBUSY_LO",    THM_BBUSY_LO,       0},
    {"BBUSY_HI",    THM_BBUSY_HI,       0},
    {"MBUSY_LO",    THM_MBUSY_LO,       0},
    {"MBUSY_HI",    THM_MBUSY_HI,       0},
    {"TASKS",       THM_TASKS,          0},
    {"IDBUSY_LO",   THM_IDBUSY_LO,      0},
    {"IDBUSY_HI",   THM_IDBUSY_HI,      0},
    {"MULTS",       THM_MULTS,          0},
};

struct field_row {
    const char *reg;
    const char *name;
    uint32_t    mask;
};

static const struct field_row field_rows[] = {
    {"ID",          "CODE",             THM_ID_CODE_MASK},
    {"ID",          "MAJOR",            THM_ID_MAJOR_MASK},
    {"ID",          "MINOR",            THM_ID_MINOR_MASK},
    {"CTRL",        "ENABLE",           THM_CTRL_ENABLE},
    {"CTRL",        "PERF_EN",          THM_CTRL_PERF_EN},
    {"CTRL",        "PERF_CLEAR",       THM_CTRL_PERF_CLEAR},
    {"STATUS",      "BUSY",             THM_STATUS_BUSY},
    {"STATUS",      "RING0_ACTIVE",     THM_STATUS_RING0_ACTIVE},
    {"STATUS",      "RING1_ACTIVE",     THM_STATUS_RING1_ACTIVE},
    {"STATUS",      "CPL_HOLD",         THM_STATUS_CPL_HOLD},
    {"ERR",         "CPL_WRITE",        THM_ERR_CPL_WRITE},
    {"ERR",         "DOORBELL",         THM_ERR_DOORBELL},
    {"ERR",         "CONFIG",           THM_ERR_CONFIG},
    {"IRQ_STATUS",  "CPL",              THM_IRQ_CPL},
    {"IRQ_STATUS",  "ERR",              THM_IRQ_ERR},
    {"IRQ_ENABLE",  "CPL",              THM_IRQ_CPL},
    {"IRQ_ENABLE",  "ERR",              THM_IRQ_ERR},
    {"R0_ABORT",    "ABORT",            THM_R_ABORT_ABORT},
};

struct code_row {
    const char *kind;
    const char *name;
    uint32_t    value;
};

static const struct code_row code_rows[] = {
    {"status",      "DONE",             THM_ST_DONE},
    {"status",      "ABORTED",          THM_ST_ABORTED},
    {"status",      "DESC_ERR",         THM_ST_DESC_ERR},
    {"status",      "FETCH_ERR",        THM_ST_FETCH_ERR},
    {"status",      "READ_ERR",         THM_ST_READ_ERR},
    {"status",      "WRITE_ERR",        THM_ST_WRITE_ERR},
    {"qm",          "2",                THM_QM_QPSK},
    {"qm",          "4",                THM_QM_16QAM},
    {"qm",          "6",                THM_QM_64QAM},
    {"qm",          "8",                THM_QM_256QAM},
    {"pass",        "first",            THM_PASS_FIRST},
    {"pass",        "feedback",         THM_PASS_FEEDBACK},
    {"buffer",      "y",                THM_BUF_Y},
    {"buffer",      "chan",             THM_BUF_CHAN},
    {"buffer",      "mf",               THM_BUF_MF},
    {"buffer",      "prior",            THM_BUF_PRIOR},
    {"buffer",      "llr",              THM_BUF_LLR},
    {"buffer",      "stat",             THM_BUF_STAT},
    {"buffer",      "count",            THM_NUM_BUFFERS},
    {"stride",      "chan",             THM_CHAN_STRIDE},
    {"stride",      "mf",               THM_MF_STRIDE},
    {"stride",      "irc_chan",         THM_IRC_CHAN_STRIDE},
    {"stride",      "irc_mf",           THM_IRC_MF_STRIDE},
    {"size",        "descriptor",       sizeof(struct thm_descriptor)},
    {"size",        "completion",       sizeof(struct thm_completion)},
    {"size",        "statistics",       sizeof(struct thm_statistics)},
    {"size",        "white",            THM_WHITE_BYTES},
    {"size",        "cov_entries",      THM_COV_ENTRIES},
    {"reset",       "ID",               THM_ID_VALUE},
    {"reset",       "MULTS",            THM_MULTS_VALUE},
    {"readback",    "CTRL",             THM_CTRL_READ_MASK},
};

static void print_registers(void)
{
    size_t i;

    for (i = 0; i < sizeof reg_rows / sizeof reg_rows[0]; i++) {
        printf("reg %s %x\n", reg_rows[i].name, (unsigned)reg_rows[i].offset);
        if (reg_rows[i].mask != 0)
            printf("mask %s %x\n", reg_rows[i].name, (unsigned)reg_rows[i].mask);
    }
    for (i = 0; i < sizeof field_rows / sizeof field_rows[0]; i++)
        printf("field %s.%s %x\n", field_rows[i].reg, field_rows[i].name, (unsigned)field_rows[i].mask);
    for (i = 0; i < sizeof code_rows / sizeof code_rows[0]; i++)
        printf("%s %s %x\n", code_rows[i].kind, code_rows[i].name, (unsigned)code_rows[i].value);
}

/* --------------------------------------------------------------------------
 * Helpers
 * -------------------------------------------------------------------------- */
static void fail(const char *what, const char *id)
{
    fprintf(stderr, "header_check: %s in record %s\n", what, id);
    exit(1);
}

static void put_word(uint8_t *bytes, uint32_t offset, uint32_t value)
{
    bytes[offset]     = (uint8_t)value;
    bytes[offset + 1] = (uint8_t)(value >> 8);
    bytes[offset + 2] = (uint8_t)(value >> 16);
    bytes[offset + 3] = (uint8_t)(value >> 24);
}

static uint32_t get_word(const uint8_t *bytes, uint32_t offset)
{
    return (uint32_t)bytes[offset] | (uint32_t)bytes[offset + 1] << 8 |
           (uint32_t)bytes[offset + 2] << 16 | (uint32_t)bytes[offset + 3] << 24;
}

static void print_bytes(const char *kind, const char *id, const uint8_t *bytes, size_t count)
{
    size_t offset;

    printf("%s %s", kind, id);
    for (offset = 0; offset + 4 <= count; offset += 4)
        printf(" %08x", (unsigned)get_word(bytes, (uint32_t)offset));
    printf("\n");
}

static uint32_t complex_word(unsigned long long re, unsigned long long im)
{
    return ((uint32_t)re & 0xFFFFu) | ((uint32_t)im & 0xFFFFu) << 16;
}

/* --------------------------------------------------------------------------
 * Descriptor
 * -------------------------------------------------------------------------- */
static void build_descriptor(const char *id, const unsigned long long *v)
{
    struct thm_descriptor desc;
    uint8_t bytes[sizeof desc];
    unsigned long long nl = v[3];
    unsigned long long nranges = v[4];
    unsigned layer, range, buffer;

    memset(&desc, 0, sizeof desc);
    desc.tag = (uint32_t)v[0];
    desc.mode = THM_DESC_MODE(v[1], nl, nranges, v[5]);
    if (v[2] & 1u)
        desc.mode |= THM_DESC_IRC;
    if (v[2] & 2u)
        desc.mode |= THM_DESC_PREC;
    if (v[2] & 4u)
        desc.mode |= THM_DESC_NORM;
    desc.symbols = THM_DESC_SYMBOLS(v[6], v[7], v[8]);
    for (layer = 0; layer < nl; layer++)
        desc.qm |= THM_DESC_QM(layer, v[9 + layer]);
    for (range = 0; range < nranges; range++)
        desc.prb_range[range] = THM_DESC_RANGE(v[17 + 2 * range], v[18 + 2 * range]);
    for (buffer = 0; buffer < THM_NUM_BUFFERS; buffer++) {
        desc.buffer[buffer].base_lo = (uint32_t)v[33 + 2 * buffer];
        desc.buffer[buffer].base_hi = (uint32_t)(v[33 + 2 * buffer] >> 32) & 0xFFu;
        desc.buffer[buffer].size = (uint32_t)v[34 + 2 * buffer];
    }

    memcpy(bytes, &desc, sizeof desc);
    print_bytes("desc", id, bytes, sizeof bytes);
}

/* --------------------------------------------------------------------------
 * Buffer layouts
 * -------------------------------------------------------------------------- */
static void print_layout(const char *id, const unsigned long long *v)
{
    unsigned long long irc = v[0], o = v[1], r = v[2], q = v[3], c = v[4], s = v[5], k = v[6], l = v[7];

    printf("y %s %x\n", id, (unsigned)THM_Y_OFFSET(s, k));
    printf("column %s %x\n", id, (unsigned)THM_CHAN_COLUMN(l));
    if (irc) {
        printf("chan %s %x\n", id, (unsigned)THM_IRC_CHAN_OFFSET(o, r));
        printf("cov_at %s %x\n", id, (unsigned)(THM_IRC_CHAN_OFFSET(o, r) + THM_COV_OFFSET));
        printf("mf %s %x\n", id, (unsigned)THM_IRC_MF_OFFSET(o, r, q, c));
        printf("white_at %s %x\n", id, (unsigned)(THM_IRC_MF_OFFSET(o, r, 0, 0) + THM_WHITE_OFFSET));
    } else {
        printf("chan %s %x\n", id, (unsigned)THM_CHAN_OFFSET(o, r));
        printf("mf %s %x\n", id, (unsigned)THM_MF_OFFSET(o, r, q, c));
    }
}

static void build_n0(const char *id, const unsigned long long *v)
{
    printf("n0 %s %x\n", id, (unsigned)THM_CHAN_N0(v[0], v[1]));
}

static void build_covariance(const char *id, const unsigned long long *v)
{
    uint8_t record[CHAN_BYTES];
    unsigned i, j;

    memset(record, 0, sizeof record);
    for (i = 0; i < 16; i++) {
        for (j = i; j < 16; j++) {
            uint32_t entry = THM_COV_ENTRY(i, j);

            if (entry + 4 > THM_COV_EXP_OFFSET)
                fail("covariance entry past the exponent", id);
            put_word(record, entry, complex_word(v[1 + 2 * (16 * i + j)], v[2 + 2 * (16 * i + j)]));
        }
    }
    put_word(record, THM_COV_EXP_OFFSET, (uint32_t)v[0] & THM_COV_EXP_MASK);
    print_bytes("cov", id, record, sizeof record);
}

static void build_white(const char *id, const unsigned long long *v)
{
    uint8_t record[THM_WHITE_BYTES];
    unsigned long long nl = v[0];
    unsigned i, j;
    uint32_t exponent;

    memset(record, 0, sizeof record);
    for (i = 0; i < nl; i++) {
        for (j = i; j < nl; j++) {
            uint32_t entry = THM_WHITE_ENTRY(i, j);

            if (entry + 8 > THM_WHITE_N0_OFFSET)
                fail("Gram entry past N0", id);
            put_word(record, entry, (uint32_t)v[4 + 2 * (8 * i + j)]);
            put_word(record, entry + 4, (uint32_t)v[5 + 2 * (8 * i + j)]);
        }
    }
    put_word(record, THM_WHITE_N0_OFFSET, (uint32_t)v[1] & THM_WHITE_N0_MASK);
    exponent = (uint32_t)v[2] & THM_WHITE_EXP_MASK;
    if (v[3])
        exponent |= THM_WHITE_COV_FLAG;
    put_word(record, THM_WHITE_EXP_OFFSET, exponent);
    print_bytes("white", id, record, sizeof record);
}

/* --------------------------------------------------------------------------
 * Completion entry and statistics record
 * -------------------------------------------------------------------------- */
static void read_completion(const char *id, const unsigned long long *v)
{
    struct thm_completion entry;
    uint8_t bytes[sizeof entry];
    const struct thm_completion *e = &entry;
    unsigned word, layer;

    if (sizeof bytes != 64)
        fail("completion entry not 64 bytes", id);
    for (word = 0; word < 16; word++)
        put_word(bytes, 4 * word, (uint32_t)v[word]);
    memcpy(&entry, bytes, sizeof entry);

    printf("cpl %s %x %x %x %x %x %x %x %x", id, (unsigned)e->tag, (unsigned)THM_CPL_INDEX(e),
           (unsigned)THM_CPL_RING(e), (unsigned)THM_CPL_STATUS(e), (unsigned)THM_CPL_TASKS(e),
           (unsigned)THM_CPL_FLAGGED(e), (unsigned)e->llr_saturations, (unsigned)e->hhy_saturations);
    for (layer = 0; layer < 8; layer++)
        printf(" %d", e->mean_sinr_db[layer]);
    printf(" %x\n", (unsigned)THM_CPL_COV_FLAGGED(e));
}

static void read_statistics(const char *id, const unsigned long long *v)
{
    struct thm_statistics record;
    uint8_t bytes[sizeof record];
    const struct thm_statistics *s = &record;
    unsigned word, layer;

    if (sizeof bytes != 32)
        fail("statistics record not 32 bytes", id);
    for (word = 0; word < 8; word++)
        put_word(bytes, 4 * word, (uint32_t)v[word]);
    memcpy(&record, bytes, sizeof record);

    printf("stat %s %x %x %x %x %x %x %x %x %x", id, (unsigned)THM_STAT_PRB(s), (unsigned)THM_STAT_OCCASION(s),
           (unsigned)THM_STAT_FLAGGED(s), (unsigned)THM_STAT_READ_ERR(s), (unsigned)THM_STAT_COV(s),
           (unsigned)THM_STAT_RE_COUNT(s), (unsigned)THM_STAT_BLOCK_EXP(s), (unsigned)THM_STAT_LLR_SAT(s),
           (unsigned)THM_STAT_HHY_SAT(s));
    for (layer = 0; layer < 8; layer++)
        printf(" %d", s->sinr_db[layer]);
    printf("\n");
}

/* --------------------------------------------------------------------------
 * Input lines
 * -------------------------------------------------------------------------- */
struct kind_row {
    const char *kind;
    int         count;
    void      (*action)(const char *id, const unsigned long long *v);
};

static const struct kind_row kind_rows[] = {
    {"desc",    45,         build_descriptor},
    {"layout",  8,          print_layout},
    {"n0",      2,          build_n0},
    {"cov",     513,        build_covariance},
    {"white",   132,        build_white},
    {"cpl",     16,         read_completion},
    {"stat",    8,          read_statistics},
};

int main(void)
{
    unsigned long records = 0;

    print_registers();

    while (fgets(line, sizeof line, stdin) != NULL) {
        char *kind, *id, *token, *end;
        size_t i;
        int count = 0;

        if (strchr(line, '\n') == NULL)
            fail("line too long", "?");
        kind = strtok(line, " \n");
        if (kind == NULL)
            continue;
        id = strtok(NULL, " \n");
        if (id == NULL)
            fail("no record name", kind);
        while ((token = strtok(NULL, " \n")) != NULL) {
            if (count == MAX_VALUES)
                fail("too many values", id);
            values[count++] = strtoull(token, &end, 16);
            if (*end != '\0')
                fail("value not hexadecimal", id);
        }

        for (i = 0; i < sizeof kind_rows / sizeof kind_rows[0]; i++)
            if (strcmp(kind, kind_rows[i].kind) == 0)
                break;
        if (i == sizeof kind_rows / sizeof kind_rows[0])
            fail("unknown kind", id);
        if (count != kind_rows[i].count)
            fail("wrong number of values", id);
        kind_rows[i].action(id, values);
        records++;
    }

    printf("records %lu\n", records);
    return 0;
}
