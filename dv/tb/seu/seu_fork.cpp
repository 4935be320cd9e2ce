/* SEU testbench: process checkpoints of the campaign (DPI-C, imported by tb_top_seu.svh).
 *
 * The campaign runs the golden simulation once per configuration and, at the cycle of each
 * planned upset, copies the whole simulator process with fork(): the copy (the child) starts
 * the injection from the exact state of that cycle and runs on to the end of the program,
 * while the golden process goes on to the next planned cycle. Each run thus costs the cycles
 * from its upset to the end only. The simulator is single-threaded (no --threads), so the copy
 * holds the complete model, the testbench and its coroutines.
 * The child works in its own run folder: stdout and stderr go to <run>/test.log, and every
 * other file the parent had open for writing (trace.log and the like) is pointed at /dev/null,
 * so the parent's files are never written twice. A wall-clock alarm ends a child that runs too
 * long; it then has no verdict line, which the campaign reports as a run that did not finish.
 */
#include <errno.h>
#include <fcntl.h>
#include <signal.h>
#include <stdio.h>
#include <stdlib.h>
#include <sys/stat.h>
#include <sys/time.h>
#include <sys/types.h>
#include <sys/wait.h>
#include <unistd.h>

extern "C" {
int    seu_fork_run(const char *run_dir, int max_children, int timeout_s);
void   seu_wait_runs(void);
double seu_run_seconds(void);
}

static int    seu_children;
static double seu_child_start;

static double seu_now(void) {
  struct timeval tv;
  gettimeofday(&tv, NULL);
  return (double)tv.tv_sec + 1e-6 * (double)tv.tv_usec;
}

/* Waits for one child to end; returns 0 when there was none. */
static int seu_reap_one(void) {
  int status;
  pid_t pid;
  do {
    pid = waitpid(-1, &status, 0);
  } while (pid < 0 && errno == EINTR);
  if (pid <= 0) return 0;
  seu_children--;
  return 1;
}

/* Points every descriptor above 2 that is open for writing at /dev/null. */
static void seu_detach_files(void) {
  int null_fd = open("/dev/null", O_WRONLY);
  long max_fd = sysconf(_SC_OPEN_MAX);
  if (null_fd < 0) return;
  if (max_fd < 0 || max_fd > 4096) max_fd = 4096;
  for (int fd = 3; fd < max_fd; fd++) {
    int flags;
    if (fd == null_fd) continue;
    flags = fcntl(fd, F_GETFL);
    if (flags < 0) continue;
    if ((flags & O_ACCMODE) != O_RDONLY) dup2(null_fd, fd);
  }
  close(null_fd);
}

/* Copies the process. Waits first while max_children copies are running. Returns 1 in the
 * copy (which now works in run_dir, with its output in run_dir/test.log and an alarm after
 * timeout_s seconds), 0 in the golden process, -1 when the copy could not be made. */
int seu_fork_run(const char *run_dir, int max_children, int timeout_s) {
  pid_t pid;
  while (seu_children >= max_children && seu_reap_one()) {
  }
  fflush(NULL);
  pid = fork();
  if (pid < 0) return -1;
  if (pid > 0) {
    seu_children++;
    return 0;
  }
  seu_children = 0;
  seu_child_start = seu_now();
  if (mkdir(run_dir, 0777) != 0 && errno != EEXIST) _exit(3);
  if (chdir(run_dir) != 0) _exit(3);
  seu_detach_files();
  {
    int log_fd = open("test.log", O_WRONLY | O_CREAT | O_TRUNC, 0666);
    if (log_fd < 0) _exit(3);
    dup2(log_fd, 1);
    dup2(log_fd, 2);
    close(log_fd);
  }
  signal(SIGALRM, SIG_DFL);
  alarm((unsigned)timeout_s);
  return 1;
}

/* Waits for every copy still running (called by the golden process at its end). */
void seu_wait_runs(void) {
  fflush(NULL);
  while (seu_children > 0 && seu_reap_one()) {
  }
}

/* Wall-clock seconds since this copy was made (0 in the golden process). */
double seu_run_seconds(void) {
  return seu_child_start == 0.0 ? 0.0 : seu_now() - seu_child_start;
}
