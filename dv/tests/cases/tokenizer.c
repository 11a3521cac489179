typedef unsigned long word;

#define TEXT_SIZE 5000

enum { TOKEN_KEYWORD, TOKEN_NAME, TOKEN_NUMBER, TOKEN_STRING, TOKEN_OPERATOR, TOKEN_COMMENT, TOKEN_KINDS };

static volatile word sink;
static char text[TEXT_SIZE + 64];
static word token_count[TOKEN_KINDS];
static word seed = 0x6a09e667f3bcc909ul;

static const char *const keywords[] = {"if", "else", "while", "for", "return", "int", "long", "break", "struct", 0};
static const char *const names[] = {"count", "value", "next", "index", "total", "node", "left", "right",
                                    "buffer", "length", "i", "j", "state", "limit", 0};
static const char operators[] = "+-*/=<>!&|(){}[];,.";

__attribute__((noinline)) static word next_random(void) {
  seed ^= seed << 13;
  seed ^= seed >> 7;
  seed ^= seed << 17;
  return seed;
}

__attribute__((noinline)) static int append_word(int at, const char *const *list, word choice) {
  int count = 0;
  while (list[count]) count++;
  const char *source = list[choice % (word)count];
  while (*source) text[at++] = *source++;
  return at;
}

__attribute__((noinline)) static int generate(void) {
  int at = 0;
  while (at < TEXT_SIZE) {
    word random = next_random();
    switch ((random >> 3) % 10) {
      case 0:
      case 1:
        at = append_word(at, keywords, random >> 16);
        break;
      case 2:
      case 3:
      case 4:
        at = append_word(at, names, random >> 16);
        if ((random >> 40) % 4 == 0) text[at++] = (char)('0' + (random >> 44) % 10);
        break;
      case 5: {
        int digits = 1 + (int)((random >> 16) % 5);
        for (int i = 0; i < digits; i++) text[at++] = (char)('0' + (random >> (20 + 4 * i)) % 10);
        break;
      }
      case 6:
      case 7:
        text[at++] = operators[(random >> 16) % (sizeof operators - 1)];
        if ((random >> 24) % 3 == 0) text[at++] = '=';
        break;
      case 8:
        text[at++] = '"';
        at = append_word(at, names, random >> 16);
        text[at++] = ' ';
        at = append_word(at, names, random >> 32);
        text[at++] = '"';
        break;
      default:
        if ((random >> 16) % 4 == 0) {
          text[at++] = '/';
          text[at++] = '/';
          at = append_word(at, names, random >> 20);
          text[at++] = '\n';
        } else {
          text[at++] = ';';
        }
        break;
    }
    switch ((random >> 50) % 6) {
      case 0: text[at++] = '\n'; break;
      case 1: text[at++] = '\t'; break;
      default: text[at++] = ' '; break;
    }
  }
  text[at] = 0;
  return at;
}

static int is_letter(char c) { return (c >= 'a' && c <= 'z') || (c >= 'A' && c <= 'Z') || c == '_'; }
static int is_digit(char c) { return c >= '0' && c <= '9'; }

__attribute__((noinline)) static int is_keyword(const char *start, int length) {
  for (int k = 0; keywords[k]; k++) {
    const char *keyword = keywords[k];
    int i = 0;
    while (i < length && keyword[i] == start[i]) i++;
    if (i == length && keyword[i] == 0) return 1;
  }
  return 0;
}

__attribute__((noinline)) static word tokenize(const char *cursor) {
  word checksum = 0;
  while (*cursor) {
    char c = *cursor;
    if (c == ' ' || c == '\t' || c == '\n') {
      cursor++;
      continue;
    }
    const char *start = cursor;
    int kind;
    if (is_letter(c)) {
      while (is_letter(*cursor) || is_digit(*cursor)) cursor++;
      kind = is_keyword(start, (int)(cursor - start)) ? TOKEN_KEYWORD : TOKEN_NAME;
    } else if (is_digit(c)) {
      while (is_digit(*cursor)) cursor++;
      kind = TOKEN_NUMBER;
    } else if (c == '"') {
      cursor++;
      while (*cursor && *cursor != '"') cursor++;
      if (*cursor) cursor++;
      kind = TOKEN_STRING;
    } else if (c == '/' && cursor[1] == '/') {
      while (*cursor && *cursor != '\n') cursor++;
      kind = TOKEN_COMMENT;
    } else {
      cursor++;
      if (*cursor == '=' && (c == '=' || c == '<' || c == '>' || c == '!' || c == '+' || c == '-')) cursor++;
      kind = TOKEN_OPERATOR;
    }
    token_count[kind]++;
    checksum = checksum * 31 + (word)(cursor - start) + (word)kind;
  }
  return checksum;
}

int main(void) {
  word total = (word)generate();
  total += tokenize(text);
  for (int kind = 0; kind < TOKEN_KINDS; kind++) total += token_count[kind] << (4 * kind);
  sink = total;
  return 0;
}
