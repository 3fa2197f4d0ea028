#include <errno.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <sys/stat.h>

#ifdef __cplusplus
extern "C" {
#endif

#define TB_TOP_FILES 16

static FILE *files[TB_TOP_FILES];

/* mkdir -p; returns 0 when the folder exists afterwards */
int tb_top_mkdir(const char *path) {
  char folder[1024];
  struct stat info;
  snprintf(folder, sizeof(folder), "%s", path);
  for (char *p = folder + 1; *p; p++) {
    if (*p == '/') {
      *p = '\0';
      mkdir(folder, 0777);
      *p = '/';
    }
  }
  mkdir(folder, 0777);
  return (stat(folder, &info) == 0 && S_ISDIR(info.st_mode)) ? 0 : 1;
}

int tb_top_exists(const char *path) {
  struct stat info;
  return stat(path, &info) == 0;
}

/* binary files by slot, because %c of a zero byte differs between simulators */
int tb_top_open(const char *path, const char *mode) {
  for (int slot = 0; slot < TB_TOP_FILES; slot++) {
    if (!files[slot]) {
      files[slot] = fopen(path, mode);
      if (!files[slot]) {
        printf("tb_top: cannot open %s: %s\n", path, strerror(errno));
        return -1;
      }
      return slot;
    }
  }
  printf("tb_top: no free file slot for %s\n", path);
  return -1;
}

void tb_top_put(int slot, int value) {
  if (slot >= 0 && slot < TB_TOP_FILES && files[slot]) fputc(value & 0xff, files[slot]);
}

int tb_top_get(int slot) {
  if (slot < 0 || slot >= TB_TOP_FILES || !files[slot]) return -1;
  return fgetc(files[slot]);
}

void tb_top_close(int slot) {
  if (slot >= 0 && slot < TB_TOP_FILES && files[slot]) {
    fclose(files[slot]);
    files[slot] = NULL;
  }
}

/* decodes an Annex B file to raw NV12; any exit status or message counts as a failure */
int tb_top_decode(const char *stream, const char *yuv) {
  char command[2400];
  char line[512];
  int lines = 0;
  snprintf(command, sizeof(command),
           "ffmpeg -nostdin -hide_banner -v error -err_detect explode -i '%s' "
           "-fps_mode passthrough -f rawvideo -pix_fmt nv12 -y '%s' 2>&1",
           stream, yuv);
  FILE *pipe = popen(command, "r");
  if (!pipe) {
    printf("tb_top: cannot start ffmpeg\n");
    return 1;
  }
  while (fgets(line, sizeof(line), pipe)) {
    if (lines < 8) printf("ffmpeg: %s", line);
    lines++;
  }
  int status = pclose(pipe);
  if (status != 0) printf("tb_top: ffmpeg exit status %d on %s\n", status, stream);
  fflush(stdout);
  return status != 0 || lines != 0;
}

#ifdef __cplusplus
}
#endif
