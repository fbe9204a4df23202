class ErrorLog:
    """Count every error and keep the first few messages for the log."""

    def __init__(self, keep=20):
        self.keep = keep
        self.count = 0
        self.messages = []

    def __call__(self, message):
        self.count += 1
        if len(self.messages) < self.keep:
            self.messages.append(message)

    append = __call__

    def __bool__(self):
        return self.count > 0

    def __len__(self):
        return self.count

    def dump(self, logger, title):
        for message in self.messages:
            logger.error(f"{title}: {message}")
        if self.count > len(self.messages):
            logger.error(f"{title}: {self.count - len(self.messages)} more errors not shown")
