#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <sys/stat.h>

#ifdef __cplusplus
extern "C" {
#endif

static FILE *stream_file;

/* creates the parent folders of path and opens it for writing; returns 0 on success */
int tb_s4_open(const char *path) {
  char folder[1024];
  snprintf(folder, sizeof(folder), "%s", path);
  for (char *p = folder + 1; *p; p++) {
    if (*p == '/') {
      *p = '\0';
      mkdir(folder, 0777);
      *p = '/';
    }
  }
  stream_file = fopen(path, "wb");
  return stream_file ? 0 : 1;
}

void tb_s4_put(int value) {
  if (stream_file) fputc(value & 0xff, stream_file);
}

void tb_s4_close(void) {
  if (stream_file) fclose(stream_file);
  stream_file = NULL;
}

/* decodes path with ffmpeg; a non-zero exit or any output counts as a failure */
int tb_s4_decode(const char *path) {
  char command[1200];
  char line[512];
  int lines = 0;
  snprintf(command, sizeof(command),
           "ffmpeg -nostdin -hide_banner -v error -err_detect explode -i '%s' -f null - 2>&1",
           path);
  FILE *pipe = popen(command, "r");
  if (!pipe) {
    printf("tb_s4: cannot start ffmpeg\n");
    return 1;
  }
  while (fgets(line, sizeof(line), pipe)) {
    if (lines < 20) printf("ffmpeg: %s", line);
    lines++;
  }
  int status = pclose(pipe);
  if (status != 0) printf("tb_s4: ffmpeg exit status %d\n", status);
  if (lines != 0) printf("tb_s4: ffmpeg printed %d lines\n", lines);
  fflush(stdout);
  return status != 0 || lines != 0;
}

#ifdef __cplusplus
}
#endif
