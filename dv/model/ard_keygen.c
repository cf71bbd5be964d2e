/* Parser key generator */

#include <errno.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "ard_pkt.h"

#define MAX_BEATS (ARD_MAX_FRAME / ARD_BEAT_BYTES)

/* Read one schedule line: MAC bit, then one idle count per beat */
static int read_schedule(FILE *file, unsigned line_number, unsigned beats,
                         int *mac_error, unsigned *idle)
{
    char line[8192];
    char *cursor;
    char *end;
    unsigned count = 0;
    unsigned long value;

    if (!fgets(line, sizeof(line), file)) {
        fprintf(stderr, "ard_keygen: schedule ends before frame %u\n",
                line_number);
        return -1;
    }
    if (!strchr(line, '\n') && !feof(file)) {
        fprintf(stderr, "ard_keygen: schedule line %u is too long\n",
                line_number);
        return -1;
    }

    cursor = line;
    errno = 0;
    value = strtoul(cursor, &end, 10);
    if (end == cursor || errno || value > 1) {
        fprintf(stderr, "ard_keygen: schedule line %u: bad MAC error bit\n",
                line_number);
        return -1;
    }
    *mac_error = (int)value;
    cursor = end;

    for (;;) {
        while (*cursor == ' ' || *cursor == '\t')
            cursor++;
        if (*cursor == '\n' || *cursor == '\r' || *cursor == '\0')
            break;
        errno = 0;
        value = strtoul(cursor, &end, 10);
        if (end == cursor || errno || value > 1000000000ul) {
            fprintf(stderr, "ard_keygen: schedule line %u: bad idle count\n",
                    line_number);
            return -1;
        }
        if (count == beats) {
            fprintf(stderr,
                    "ard_keygen: schedule line %u: more than %u idle counts\n",
                    line_number, beats);
            return -1;
        }
        idle[count++] = (unsigned)value;
        cursor = end;
    }
    if (count != beats) {
        fprintf(stderr,
                "ard_keygen: schedule line %u: %u idle counts for %u beats\n",
                line_number, count, beats);
        return -1;
    }
    return 0;
}

int main(int argc, char **argv)
{
    static uint8_t frame[ARD_MAX_FRAME];
    unsigned idle[MAX_BEATS];
    uint64_t cycle[MAX_BEATS];
    char error[256];
    char text[ARD_KEY_HEX + 1];
    uint64_t previous = 0;
    unsigned frames = 0;
    unsigned exceptions = 0;
    ard_pcap *pcap;
    FILE *schedule;
    FILE *out;
    int status = 0;

    if (argc != 4) {
        fprintf(stderr, "usage: ard_keygen IN.pcap SCHEDULE.txt OUT.hex\n");
        return 2;
    }
    pcap = ard_pcap_open(argv[1], error, sizeof(error));
    if (!pcap) {
        fprintf(stderr, "ard_keygen: %s\n", error);
        return 1;
    }
    schedule = fopen(argv[2], "r");
    if (!schedule) {
        fprintf(stderr, "ard_keygen: %s: cannot open\n", argv[2]);
        ard_pcap_close(pcap);
        return 1;
    }
    out = fopen(argv[3], "w");
    if (!out) {
        fprintf(stderr, "ard_keygen: %s: cannot create\n", argv[3]);
        fclose(schedule);
        ard_pcap_close(pcap);
        return 1;
    }

    /* Parse every frame at its scheduled beat cycles */
    for (;;) {
        unsigned len;
        unsigned beats;
        int mac_error;
        ard_key key;
        int got = ard_pcap_next(pcap, frame, sizeof(frame), &len, error,
                                sizeof(error));

        if (got == 0)
            break;
        if (got < 0) {
            fprintf(stderr, "ard_keygen: %s: frame %u: %s\n", argv[1],
                    frames, error);
            status = 1;
            break;
        }
        beats = ard_beat_count(len);
        if (read_schedule(schedule, frames + 1, beats, &mac_error, idle)) {
            status = 1;
            break;
        }
        ard_beat_cycles(previous, idle, beats, cycle);
        previous = cycle[beats - 1];
        ard_parse(frame, len, cycle, mac_error, frames, &key);
        ard_key_hex(&key, text);
        fprintf(out, "%s\n", text);
        if (key.exc)
            exceptions++;
        frames++;
    }

    /* Reject schedule lines left over */
    if (status == 0) {
        char line[64];

        while (fgets(line, sizeof(line), schedule)) {
            if (strspn(line, " \t\r\n") != strlen(line)) {
                fprintf(stderr, "ard_keygen: schedule has more lines than "
                                "the pcap has frames\n");
                status = 1;
                break;
            }
        }
    }

    fclose(schedule);
    ard_pcap_close(pcap);
    if (fclose(out) != 0) {
        fprintf(stderr, "ard_keygen: %s: write failed\n", argv[3]);
        status = 1;
    }
    if (status == 0)
        printf("ard_keygen: %u frames, %u with an exception class, keys in "
               "%s\n",
               frames, exceptions, argv[3]);
    return status;
}
