# A recorded error ends the test at once, with the message that the check at the
# end of the test would give, so a failing run stops at its first fault. The
# error stays in its list, so the end-of-test checks still see it.


def port_error(errors, text):
    port_errors(errors, [text])


def port_errors(errors, found):
    if not found:
        return
    errors.extend(found)
    raise AssertionError(f"{len(errors)} port errors, first: {errors[0]}")


def scoreboard_error(errors, text):
    errors.append(text)
    raise AssertionError(f"{len(errors)} scoreboard errors, first: {errors[0]}")
