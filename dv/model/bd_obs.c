// Codeword observer link to the reedsolo server

#include <arpa/inet.h>
#include <netinet/in.h>
#include <pthread.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <sys/socket.h>
#include <time.h>
#include <unistd.h>

#include "bd_rs.h"

#ifdef __cplusplus
extern "C" {
#endif

#define OBS_RECORD_BYTES (20 + 2 * BD_RS_N + 2 * BD_RS_K)

struct obs_record {
    struct obs_record *next;
    unsigned char bytes[OBS_RECORD_BYTES];
};

static int obs_fd = -1;
static pthread_t obs_writer, obs_reader;
static pthread_mutex_t obs_lock = PTHREAD_MUTEX_INITIALIZER;
static pthread_cond_t obs_wake = PTHREAD_COND_INITIALIZER;
static struct obs_record *obs_head, *obs_tail;
static int obs_closing, obs_done, obs_checked, obs_mismatch, obs_sent;

static void put_u32(unsigned char *p, uint32_t v)
{
    for (int i = 0; i < 4; i++)
        p[i] = (unsigned char)(v >> (8 * i));
}

static void *writer_main(void *arg)
{
    (void)arg;
    for (;;) {
        pthread_mutex_lock(&obs_lock);
        while (!obs_head && !obs_closing)
            pthread_cond_wait(&obs_wake, &obs_lock);
        struct obs_record *rec = obs_head;
        if (rec) {
            obs_head = rec->next;
            if (!obs_head)
                obs_tail = NULL;
        }
        pthread_mutex_unlock(&obs_lock);
        if (!rec)
            break;
        size_t off = 0;
        while (off < OBS_RECORD_BYTES) {
            ssize_t n = send(obs_fd, rec->bytes + off, OBS_RECORD_BYTES - off, MSG_NOSIGNAL);
            if (n <= 0)
                break;
            off += (size_t)n;
        }
        free(rec);
    }

    // Mark the end of the session
    unsigned char end[OBS_RECORD_BYTES];
    memset(end, 0, sizeof(end));
    memcpy(end, "DONE", 4);
    send(obs_fd, end, sizeof(end), MSG_NOSIGNAL);
    return NULL;
}

static void *reader_main(void *arg)
{
    (void)arg;
    char line[512];
    size_t used = 0;
    for (;;) {
        ssize_t n = recv(obs_fd, line + used, sizeof(line) - 1 - used, 0);
        if (n <= 0)
            break;
        used += (size_t)n;
        line[used] = 0;
        char *end;
        while ((end = strchr(line, '\n'))) {
            *end = 0;
            if (!strncmp(line, "DONE", 4)) {
                pthread_mutex_lock(&obs_lock);
                sscanf(line + 5, "%d %d", &obs_checked, &obs_mismatch);
                obs_done = 1;
                pthread_mutex_unlock(&obs_lock);
            } else {
                printf("rs check: %s\n", line);
                fflush(stdout);
            }
            size_t rest = used - (size_t)(end + 1 - line);
            memmove(line, end + 1, rest);
            used = rest;
            line[used] = 0;
        }
        if (used == sizeof(line) - 1)
            used = 0;
    }
    pthread_mutex_lock(&obs_lock);
    obs_done = obs_done ? 1 : -1;
    pthread_mutex_unlock(&obs_lock);
    return NULL;
}

int bd_obs_open(int port)
{
    if (obs_fd >= 0)
        return 0;
    int fd = socket(AF_INET, SOCK_STREAM, 0);
    struct sockaddr_in addr;
    memset(&addr, 0, sizeof(addr));
    addr.sin_family = AF_INET;
    addr.sin_port = htons((uint16_t)port);
    addr.sin_addr.s_addr = htonl(INADDR_LOOPBACK);
    if (fd < 0 || connect(fd, (struct sockaddr *)&addr, sizeof(addr))) {
        if (fd >= 0)
            close(fd);
        return -1;
    }
    obs_fd = fd;
    pthread_create(&obs_writer, NULL, writer_main, NULL);
    pthread_create(&obs_reader, NULL, reader_main, NULL);
    return 0;
}

// Queue one codeword and return at once
void bd_obs_send(int observer, int seq, int flags, int first_bit, const uint32_t *received,
                 const uint32_t *decoded)
{
    if (obs_fd < 0)
        return;
    struct obs_record *rec = (struct obs_record *)malloc(sizeof(*rec));
    rec->next = NULL;
    unsigned char *p = rec->bytes;
    memcpy(p, "CWRD", 4);
    put_u32(p + 4, (uint32_t)observer);
    put_u32(p + 8, (uint32_t)seq);
    put_u32(p + 12, (uint32_t)flags);
    put_u32(p + 16, (uint32_t)first_bit);
    p += 20;
    for (int s = 0; s < BD_RS_N; s++) {
        uint32_t v = 0;
        for (int b = 0; b < 10; b++) {
            int bit = 10 * s + b;
            v |= ((received[bit >> 5] >> (bit & 31)) & 1u) << b;
        }
        p[2 * s] = (unsigned char)v;
        p[2 * s + 1] = (unsigned char)(v >> 8);
    }
    p += 2 * BD_RS_N;
    for (int s = 0; s < BD_RS_K; s++) {
        uint32_t v = 0;
        for (int b = 0; b < 10; b++) {
            int bit = 10 * s + b;
            v |= ((decoded[bit >> 5] >> (bit & 31)) & 1u) << b;
        }
        p[2 * s] = (unsigned char)v;
        p[2 * s + 1] = (unsigned char)(v >> 8);
    }
    pthread_mutex_lock(&obs_lock);
    if (obs_tail)
        obs_tail->next = rec;
    else
        obs_head = rec;
    obs_tail = rec;
    obs_sent++;
    pthread_cond_signal(&obs_wake);
    pthread_mutex_unlock(&obs_lock);
}

// Drain the server; return mismatches, or -1 when the check could not run
int bd_obs_finish(int timeout_s, int *checked, int *sent)
{
    *checked = 0;
    *sent = obs_sent;
    if (obs_fd < 0)
        return -1;
    pthread_mutex_lock(&obs_lock);
    obs_closing = 1;
    pthread_cond_signal(&obs_wake);
    pthread_mutex_unlock(&obs_lock);
    pthread_join(obs_writer, NULL);

    time_t start = time(NULL);
    int done = 0;
    while (!done && time(NULL) - start < timeout_s) {
        pthread_mutex_lock(&obs_lock);
        done = obs_done;
        pthread_mutex_unlock(&obs_lock);
        if (!done)
            usleep(20000);
    }
    *checked = obs_checked;
    if (done != 1 || obs_checked != obs_sent)
        return -1;
    return obs_mismatch;
}

#ifdef __cplusplus
}
#endif
