#define _POSIX_C_SOURCE 199309L

#include <time.h>

#ifdef __cplusplus
extern "C" {
#endif

static double seconds(clockid_t clock)
{
    struct timespec now;

    clock_gettime(clock, &now);
    return (double)now.tv_sec + 1e-9 * (double)now.tv_nsec;
}

double tb_wall_seconds(void)
{
    return seconds(CLOCK_MONOTONIC);
}

/* CPU time of every thread of the simulator, which a loaded machine does not stretch */
double tb_cpu_seconds(void)
{
    return seconds(CLOCK_PROCESS_CPUTIME_ID);
}

#ifdef __cplusplus
}
#endif
