#include <errno.h>
#include <signal.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <sys/types.h>
#include <sys/wait.h>
#include <unistd.h>

#ifdef __cplusplus
extern "C" {
#endif

#define DJ_MAX_TOKENS 64

static pid_t model_pid = -1;
static FILE *to_model;
static FILE *from_model;

static char *request;
static size_t request_len;
static size_t request_cap;

static char *reply;
static size_t reply_cap;
static char *tokens[DJ_MAX_TOKENS];
static int token_count;

static unsigned char *hex_bits;
static size_t hex_bit_count;
static size_t hex_bit_cap;

static long long activity_total;

static void append(const char *text, size_t len) {
  if (request_len + len + 2 > request_cap) {
    request_cap = 2 * (request_len + len + 2);
    request = (char *)realloc(request, request_cap);
  }
  memcpy(request + request_len, text, len);
  request_len += len;
  request[request_len] = '\0';
}

int dj_model_open(const char *command) {
  int down[2];
  int up[2];
  if (pipe(down) != 0 || pipe(up) != 0) {
    return -1;
  }
  model_pid = fork();
  if (model_pid < 0) {
    return -1;
  }
  if (model_pid == 0) {
    dup2(down[0], 0);
    dup2(up[1], 1);
    close(down[0]);
    close(down[1]);
    close(up[0]);
    close(up[1]);
    execl("/bin/sh", "sh", "-c", command, (char *)NULL);
    _exit(127);
  }
  close(down[0]);
  close(up[1]);
  to_model = fdopen(down[1], "w");
  from_model = fdopen(up[0], "r");
  signal(SIGPIPE, SIG_IGN);
  return (to_model && from_model) ? 0 : -1;
}

int dj_model_close(void) {
  int status = 0;
  if (model_pid <= 0) {
    return 0;
  }
  if (to_model) {
    fputs("quit\n", to_model);
    fflush(to_model);
    fclose(to_model);
    to_model = NULL;
  }
  if (from_model) {
    fclose(from_model);
    from_model = NULL;
  }
  waitpid(model_pid, &status, 0);
  model_pid = -1;
  return WIFEXITED(status) ? WEXITSTATUS(status) : -1;
}

// request line builder
void dj_line_begin(const char *text) {
  request_len = 0;
  append(text, strlen(text));
}

void dj_line_add(const char *text) {
  append(" ", 1);
  append(text, strlen(text));
}

void dj_hex_begin(void) { hex_bit_count = 0; }

void dj_hex_push(int value, int bits) {
  for (int bit = 0; bit < bits; bit++) {
    if (hex_bit_count + 1 > hex_bit_cap) {
      hex_bit_cap = 2 * hex_bit_cap + 64;
      hex_bits = (unsigned char *)realloc(hex_bits, hex_bit_cap);
    }
    hex_bits[hex_bit_count++] = (unsigned char)((value >> bit) & 1);
  }
}

// most significant digit first, element 0 in the least significant bit
void dj_hex_end(void) {
  static const char digit_char[] = "0123456789abcdef";
  size_t digits = (hex_bit_count + 3) / 4;
  char *text;
  if (digits == 0) {
    dj_line_add("-");
    return;
  }
  text = (char *)malloc(digits + 1);
  for (size_t d = 0; d < digits; d++) {
    int value = 0;
    for (int bit = 0; bit < 4; bit++) {
      size_t index = 4 * d + bit;
      if (index < hex_bit_count && hex_bits[index]) {
        value |= 1 << bit;
      }
    }
    text[digits - 1 - d] = digit_char[value];
  }
  text[digits] = '\0';
  dj_line_add(text);
  free(text);
}

static int read_reply(void) {
  size_t len = 0;
  int c;
  token_count = 0;
  if (!from_model) {
    return -1;
  }
  while ((c = fgetc(from_model)) != EOF && c != '\n') {
    if (len + 2 > reply_cap) {
      reply_cap = 2 * reply_cap + 256;
      reply = (char *)realloc(reply, reply_cap);
    }
    reply[len++] = (char)c;
  }
  if (c == EOF && len == 0) {
    return -1;
  }
  if (!reply) {
    reply_cap = 256;
    reply = (char *)malloc(reply_cap);
  }
  reply[len] = '\0';
  char *cursor = reply;
  while (token_count < DJ_MAX_TOKENS) {
    while (*cursor == ' ' || *cursor == '\r') {
      *cursor++ = '\0';
    }
    if (*cursor == '\0') {
      break;
    }
    tokens[token_count++] = cursor;
    while (*cursor && *cursor != ' ' && *cursor != '\r') {
      cursor++;
    }
  }
  return token_count;
}

// sends the request line and reads one reply line, returns the token count or -1
int dj_line_send(void) {
  if (!to_model) {
    return -1;
  }
  append("\n", 1);
  if (fwrite(request, 1, request_len, to_model) != request_len || fflush(to_model) != 0) {
    return -1;
  }
  return read_reply();
}

int dj_reply_next(void) { return read_reply(); }

const char *dj_request_text(void) { return request ? request : ""; }

int dj_tok_count(void) { return token_count; }

const char *dj_tok(int index) {
  return (index >= 0 && index < token_count) ? tokens[index] : "";
}

long long dj_tok_dec(int index) {
  return strtoll(dj_tok(index), NULL, 10);
}

// bit k of a hex token, zero past its end
int dj_tok_bit(int index, int bit) {
  const char *text = dj_tok(index);
  size_t len = strlen(text);
  size_t digit = (size_t)bit / 4;
  char c;
  int value;
  if (bit < 0 || digit >= len || text[0] == '-') {
    return 0;
  }
  c = text[len - 1 - digit];
  if (c >= '0' && c <= '9') {
    value = c - '0';
  } else if (c >= 'a' && c <= 'f') {
    value = c - 'a' + 10;
  } else if (c >= 'A' && c <= 'F') {
    value = c - 'A' + 10;
  } else {
    return -1;
  }
  return (value >> (bit % 4)) & 1;
}

// activity counter fed by the monitors bound into the wrappers
void dj_act_add(int bits) { activity_total += bits; }

long long dj_act_total(void) { return activity_total; }

#ifdef __cplusplus
}
#endif
